Chimes-ICU interface specification
==================================

Chimes-ICU compresses one band of a 32-row image strip, called a segment, at a time.
Software places descriptors in a ring in memory.
The unit fetches each descriptor, reads the segment over AXI, applies a wavelet transform, codes the coefficients into a stream held to the descriptor's byte budget and writes the stream to an output ring.
The stream is then read back from the ring and decoded on chip, and the reconstruction is compared with a second read of the source.
One completion record per descriptor reports the outcome and the measured error.
A decode descriptor runs only the decoding half and writes the decoded samples to memory.

This document specifies release 1.0 of the block, which the ``VERSION`` register gives as 0x00010000 (major release in bits 31:16, minor in bits 15:0), at its ports and in memory.
It is the contract against which the RTL, the reference model and the testbench are written.

Builds and parameters
---------------------

The block is one module, ``icu_top``, with four parameters.
Two builds are shipped, each with its own file list.

.. list-table::
   :header-rows: 1

   * - Parameter
     - Large build (``rtl/icu_large.f``)
     - Small build (``rtl/icu_small.f``)
   * - ``LANES`` (encoder lanes, and as many decoder lanes)
     - 4
     - 1
   * - ``SAMPLES_PER_CLOCK`` (transform rate at level 1)
     - 2
     - 1
   * - ``MAX_COLUMNS``
     - 2048
     - 1024
   * - ``SAMPLE_BITS`` (widest sample accepted)
     - 16
     - 12

Both builds write the same stream for the same segment, so either build decodes the other's streams within its own width and sample size.
A segment of B-bit samples has coefficient magnitudes of at most ``mag_bits(B) = B + 5`` bits, which is 17 for B = 12 and 21 for B = 16.
Coefficients are held as sign and magnitude in ``SAMPLE_BITS + 6`` bits (22 in the large build and 18 in the small build).

Ports
-----

The whole block runs on ``clk`` with the synchronous active-low reset ``rst_n``.
APB, AXI and the core share that clock, so there is no clock-domain crossing.

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Width
     - Description
   * - ``clk``
     - in
     - 1
     - clock of the core, APB and AXI (480 MHz target)
   * - ``rst_n``
     - in
     - 1
     - synchronous reset, active low
   * - ``s_apb_psel``, ``s_apb_penable``, ``s_apb_pwrite``
     - in
     - 1 each
     - APB4 control
   * - ``s_apb_paddr``
     - in
     - 12
     - byte address, bits 1:0 ignored
   * - ``s_apb_pwdata``
     - in
     - 32
     - write data
   * - ``s_apb_pstrb``
     - in
     - 4
     - ignored, every write is a whole word
   * - ``s_apb_pprot``
     - in
     - 3
     - ignored
   * - ``s_apb_prdata``
     - out
     - 32
     - read data
   * - ``s_apb_pready``
     - out
     - 1
     - low in reset, otherwise high in the access phase (no wait states)
   * - ``s_apb_pslverr``
     - out
     - 1
     - high for an access to an unmapped offset
   * - ``m_axi_ar*``
     - out/in
     -
     - read address: ``arid`` (4), ``araddr`` (32), ``arlen`` (8), ``arsize`` (3), ``arburst`` (2), ``arlock``, ``arcache`` (4), ``arprot`` (3), ``arvalid``, ``arready``
   * - ``m_axi_r*``
     - in/out
     -
     - read data: ``rid`` (4), ``rdata`` (128), ``rresp`` (2), ``rlast``, ``rvalid``, ``rready``
   * - ``m_axi_aw*``
     - out/in
     -
     - write address, the same fields as the read address
   * - ``m_axi_w*``
     - out/in
     -
     - write data: ``wdata`` (128), ``wstrb`` (16), ``wlast``, ``wvalid``, ``wready``
   * - ``m_axi_b*``
     - in/out
     -
     - write response: ``bid`` (4), ``bresp`` (2), ``bvalid``, ``bready``
   * - ``irq``
     - out
     - 1
     - OR of the enabled interrupt status bits

Every AXI burst is INCR with ``arsize``/``awsize`` = 4 (16 bytes), at most 16 beats, and never crosses a 4 KB boundary.
Reads cover whole 16-byte beats, so the bytes of a beat past the end of a row or stream are read and discarded.
Each traffic class has its own ID.

.. list-table::
   :header-rows: 1

   * - ID
     - Read traffic
     - Write traffic
   * - 0
     - descriptor fetch
     - encode stream
   * - 1
     - first source read
     - completion record
   * - 2
     - stream read for decoding
     - decoded samples
   * - 3
     - second source read
     - not used

``arlock`` and ``awlock`` are 0, the cache fields 4'b0011 and the protection fields 0.
Up to 16 read bursts are outstanding.
Read data can return out of order between IDs and in order within an ID.
The unit accepts read data at all times while a burst is outstanding (``rready`` never drops), because room for every beat is reserved before the address is issued.
A write address is issued only when every beat of its burst is buffered.

Memory formats
--------------

All multi-byte values in memory are little-endian.

Samples
~~~~~~~

A segment is 32 rows of W unsigned B-bit samples, where W is a multiple of 16 from 16 to ``MAX_COLUMNS`` and B is 12 or 16.
Sixteen-bit samples are stored as 16-bit words.
Twelve-bit samples are packed two in three bytes, least significant bits first.

.. list-table::
   :header-rows: 1

   * - Byte
     - 16-bit samples
     - 12-bit samples (pair s0, s1)
   * - 0
     - s0[7:0]
     - s0[7:0]
   * - 1
     - s0[15:8]
     - s0[11:8] in bits 3:0, s1[3:0] in bits 7:4
   * - 2
     - s1[7:0]
     - s1[11:4]

A row holds 2W bytes (16-bit) or 3W/2 bytes (12-bit).
Row r starts at the segment address plus r times the row stride.
The address and the stride are multiples of 16, and the stride is at least the row length.
Bytes between the end of a row and the next stride boundary are not read for encoding and not written by decoding.

Descriptors
~~~~~~~~~~~

A descriptor is 32 bytes, read as two 128-bit beats.
Word 0 selects the job type.

.. list-table:: Encode descriptor (type 0)
   :header-rows: 1

   * - Word
     - Bits
     - Field
   * - 0
     - 1:0
     - job type, 0
   * - 0
     - 2
     - filter, 0 for 5/3 and 1 for 9/7
   * - 0
     - 5:3
     - levels L, 1 to 4
   * - 0
     - 6
     - sample bits, 0 for 12 and 1 for 16
   * - 0
     - 7
     - decode-back enable
   * - 0
     - 8
     - interrupt request on completion
   * - 0
     - 31:16
     - tag
   * - 1
     - 11:0
     - width W
   * - 1
     - 31:16
     - band
   * - 2
     - 31:0
     - source address
   * - 3
     - 31:0
     - source row stride in bytes
   * - 4
     - 31:0
     - byte budget, 0 for none
   * - 5
     - 4:0
     - final plane f

.. list-table:: Decode descriptor (type 1)
   :header-rows: 1

   * - Word
     - Bits
     - Field
   * - 0
     - 1:0
     - job type, 1
   * - 0
     - 8
     - interrupt request on completion
   * - 0
     - 9
     - complete-stream flag
   * - 0
     - 31:16
     - tag
   * - 2
     - 31:0
     - stream address
   * - 3
     - 31:0
     - stream length A in bytes (the bytes available)
   * - 4
     - 31:0
     - destination address
   * - 5
     - 31:0
     - destination row stride in bytes

Bits not listed are reserved and ignored.
A decode job takes filter, levels, sample bits and width from the stream header.

The checks below are made when a descriptor is fetched.
A descriptor that fails one completes with status ``DESC_ERROR`` and moves no data.

* The job type is 0 or 1.
* Encode: W is a multiple of 16 from 16 to ``MAX_COLUMNS``, L is 1 to 4, 16-bit samples only where ``SAMPLE_BITS`` is 16, the source address and stride are multiples of 16 and the stride is at least the row length, the budget is 0 or at least 20 (the header and CRC), and f is at most ``mag_bits(B) - 1``.
* Encode: the worst-case stream fits the output ring, that is ``roundup16(worst) <= OUT_SIZE - 16``.
  With a budget, ``worst`` is the budget.
  Without one, it is ``16 + 4 + ceil(mag_bits(B) * (c + 4w + P_0 + P_1 + P_2 + P_3) / 8)`` with c, w and ``P_v`` from the section Stream format.
* Decode: the stream address, destination address and destination stride are multiples of 16.

Completion records
~~~~~~~~~~~~~~~~~~

A record is 32 bytes, written as two 128-bit beats.

.. list-table::
   :header-rows: 1

   * - Word
     - Bits
     - Field
   * - 0
     - 15:0
     - tag of the descriptor
   * - 0
     - 23:16
     - status (table below)
   * - 0
     - 24
     - decode job
   * - 0
     - 25
     - the stream was cut at its budget
   * - 0
     - 26
     - lossless: 5/3, final plane 0 and not cut
   * - 0
     - 27
     - decode-back started (encode jobs), whatever its outcome
   * - 1
     - 31:0
     - encode: offset of the stream in the output ring; decode: 0
   * - 2
     - 31:0
     - encode: stream length in bytes; decode: bytes consumed from the stream
   * - 3
     - 4:0
     - n_top
   * - 3
     - 12:8
     - last plane coded, the plane of the last pass present at least in part (n_top when none)
   * - 3
     - 18:16
     - cut sub-stream: 0 to 3 for the first sub-stream whose part in the cut pass is shorter than its length L_v, 4 when the cut pass was ignored, 7 when not cut
   * - 4
     - 31:0
     - CRC-32 of the stream
   * - 5
     - 16:0
     - maximum absolute error
   * - 6
     - 31:0
     - sum of squared errors, bits 31:0
   * - 7
     - 15:0
     - sum of squared errors, bits 47:32
   * - 7
     - 31:16
     - corrected SECDED errors of the segment, saturating

Fields that a job does not measure are 0.
A record with a status from 0x10 to 0x1F carries only the tag, the status and the decode-job bit (set for job type 1 only), and its other fields are 0.
For ``CHECK_READ_ERROR`` and ``CHECK_STREAM_ERROR`` the error figures are 0, because they were not measured, and for ``CHECK_ECC_ERROR`` they are measured on the reconstruction as it was read.
The lossless bit is set for every 5/3 encode job with final plane 0 whose stream was not cut, with or without decode-back.

For a decode job the record carries n_top from the header, the last plane from the parse (the plane of the last pass whose width code and length fields were read, or n_top when none) and cut sub-stream 7.
Bit 25 is set when the body ended at the header's budget and not also at the end of the final pass or, with the complete-stream flag clear, at the available length.
Word 4 is the stream's CRC field when it was checked and matched, and 0 for a ``TRUNCATED`` job.
Word 2 counts the bytes consumed: header, body and CRC when the CRC was checked, and header and body otherwise.
Words 1, 5 and 6, bits 15:0 of word 7, and bits 26 and 27 are 0.

.. list-table:: Status codes
   :header-rows: 1

   * - Code
     - Name
     - Meaning
   * - 0x00
     - ``OK``
     - the job finished without error
   * - 0x01
     - ``TRUNCATED``
     - decode job on a prefix of a stream, decoded as far as it goes and written
   * - 0x10
     - ``DESC_ERROR``
     - the descriptor failed a check
   * - 0x11
     - ``READ_ERROR``
     - a non-OKAY read response on the source read (encode) or the stream read (decode)
   * - 0x12
     - ``WRITE_ERROR``
     - a non-OKAY write response on the stream (encode) or the decoded samples (decode)
   * - 0x13
     - ``HEADER_ERROR``
     - the stream header failed a check, or fewer than 16 bytes were available
   * - 0x14
     - ``STREAM_ERROR``
     - a width code or length field above its limit, a CRC mismatch, or a complete stream whose body does not end where its CRC starts
   * - 0x15
     - ``ECC_ERROR``
     - an uncorrectable SECDED error in a coefficient buffer, or in a reconstruction buffer of a decode job
   * - 0x16
     - ``ABORTED``
     - the descriptor was consumed but not finished when abort was requested
   * - 0x20
     - ``LOSSLESS_FAULT``
     - decode-back of a lossless segment did not reproduce the source
   * - 0x21
     - ``CHECK_READ_ERROR``
     - a read error on the stream read-back or the second source read
   * - 0x22
     - ``CHECK_ECC_ERROR``
     - an uncorrectable SECDED error in the reconstruction buffer during decode-back
   * - 0x23
     - ``CHECK_STREAM_ERROR``
     - decode-back rejected the header or the stream

Codes 0x10 to 0x1F fail the segment.
No stream is committed, and nothing is written at a decode destination, except that a decode job's samples can be partly written before a write error or an uncorrectable error in the reconstruction buffer ends it.
After an uncorrectable error every byte written holds its decoded sample, as the section Errors specifies.
Codes 0x20 to 0x2F are given to an encode job whose stream was written with OKAY responses throughout.
That stream is complete and committed, and only its check failed.

Registers
---------

The registers are 32 bits wide at the byte offsets below.
Accesses have no wait states, and a read returns the values that the registers hold in the cycle of its setup phase.
``PADDR`` bits 1:0, ``PSTRB`` and ``PPROT`` are ignored.
An access to an offset not in the table completes with ``PSLVERR``, reads 0 and writes nothing.
A write to a read-only register is ignored without an error.
Bits that a register's fields do not list read as 0, and writes to them are ignored.
A field given without bit numbers is the whole register.

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Reset
     - Fields
   * - 0x000
     - ``ID``
     - RO
     - 0x49435531
     -
   * - 0x004
     - ``VERSION``
     - RO
     - 0x00010000
     -
   * - 0x008
     - ``BUILD``
     - RO
     - build
     - 3:0 ``LANES``, 7:4 ``SAMPLES_PER_CLOCK``, 12:8 ``SAMPLE_BITS``, 27:16 ``MAX_COLUMNS``
   * - 0x010
     - ``CTRL``
     - RW
     - 0
     - 0 ``ENABLE``, 1 ``ABORT`` (write 1 to request, reads 0)
   * - 0x014
     - ``STATUS``
     - RO
     - 0
     - 0 ``BUSY``, 1 ``HALTED``, 2 ``ABORTING``, 11:8 ``HALT_CODE``
   * - 0x018
     - ``INT_STATUS``
     - W1C
     - 0
     - 0 ``DONE``, 1 ``HALT``, 2 ``SEG_FAIL``, 3 ``LOSSLESS``, 4 ``ECC_UNCORR``, 5 ``ECC_CORR``
   * - 0x01C
     - ``INT_ENABLE``
     - RW
     - 0
     - as ``INT_STATUS``
   * - 0x020
     - ``DQ_BASE``
     - RW
     - 0
     - descriptor ring address, bits 3:0 read as 0
   * - 0x024
     - ``DQ_SIZE``
     - RW
     - 0
     - 15:0 descriptor ring entries
   * - 0x028
     - ``DQ_HEAD``
     - RO
     - 0
     - 15:0 next descriptor the unit fetches
   * - 0x02C
     - ``DQ_TAIL``
     - RW
     - 0
     - 15:0 next descriptor software writes
   * - 0x030
     - ``CQ_BASE``
     - RW
     - 0
     - completion ring address, bits 3:0 read as 0
   * - 0x034
     - ``CQ_SIZE``
     - RW
     - 0
     - 15:0 completion ring entries
   * - 0x038
     - ``CQ_HEAD``
     - RO
     - 0
     - 15:0 next record the unit writes
   * - 0x03C
     - ``CQ_TAIL``
     - RW
     - 0
     - 15:0 next record software reads
   * - 0x040
     - ``OUT_BASE``
     - RW
     - 0
     - output ring address, bits 3:0 read as 0
   * - 0x044
     - ``OUT_SIZE``
     - RW
     - 0
     - output ring size in bytes, bits 3:0 read as 0
   * - 0x048
     - ``OUT_WPTR``
     - RO
     - 0
     - offset past the last committed stream
   * - 0x04C
     - ``OUT_RPTR``
     - RW
     - 0
     - offset up to which software has consumed the ring, bits 3:0 read as 0
   * - 0x050
     - ``CNT_ECC_CORR``
     - RC
     - 0
     - corrected SECDED errors
   * - 0x054
     - ``CNT_ECC_UNCORR``
     - RC
     - 0
     - uncorrectable SECDED errors
   * - 0x058
     - ``CNT_RD_ERR``
     - RC
     - 0
     - read bursts with a non-OKAY response
   * - 0x05C
     - ``CNT_WR_ERR``
     - RC
     - 0
     - write bursts with a non-OKAY response
   * - 0x060
     - ``CNT_LOSSLESS``
     - RC
     - 0
     - lossless faults
   * - 0x064
     - ``CNT_DONE``
     - RC
     - 0
     - records written with a status below 0x10
   * - 0x068
     - ``CNT_FAILED``
     - RC
     - 0
     - records written with a status of 0x10 or above

RC marks a counter, which reads its count and is cleared by any write.
Counters saturate at 2^32 - 1.
An event in the same cycle as the clearing write is counted after the clear, so the counter then reads 1.

``STATUS.BUSY`` is 1 while a descriptor fetch is outstanding, while a consumed descriptor has no record counted in ``CQ_HEAD``, and while ``STATUS.ABORTING`` is set.
It is 0 otherwise and after reset.
A fetch is outstanding from the cycle after the unit starts it until ``DQ_HEAD`` advances for it, or after a failed fetch until ``STATUS.HALTED`` is set, and a fetch that ends during an abort is covered by ``ABORTING``.
In a cycle in which ``BUSY`` is 0, the unit starts a fetch exactly when ``CTRL.ENABLE`` is 1, ``DQ_TAIL`` is below ``DQ_SIZE`` and ``DQ_HEAD`` differs from ``DQ_TAIL``, all as a read in that cycle would return them, and no abort is requested in that cycle.
Either the fetch or the abort makes ``BUSY`` 1 from the next cycle.
The fetch's first AR handshake follows, after a delay that depends on the other traffic and on ``ARREADY``.
While ``BUSY`` is 1 for another reason, a fetch can wait for room in the unit, and the cycle in which it starts is not visible at the ports.
Its first AR handshake shows that it has started.
Clearing ``CTRL.ENABLE`` does not clear ``BUSY``, because a started fetch completes and consumed descriptors run to their records.
Once ``BUSY`` reads 0 with ``ENABLE`` clear, the unit starts no AXI transfer until ``ENABLE`` is set again.
``BUSY`` clears in the cycle in which ``CQ_HEAD`` advances past the record of the last consumed descriptor, so a read that returns that ``CQ_HEAD`` returns ``BUSY`` as 0.
After a failed fetch it clears with ``HALTED``.
At the end of an abort it clears with ``ABORTING``, which clears in the cycle in which ``HALTED`` is set, unless the queue is halted on a failed record write.
A record whose write failed is not counted in ``CQ_HEAD``, so ``BUSY`` stays 1 while the queue is halted on it.
Writes of ``DQ_SIZE`` and ``CQ_SIZE`` clear the indices without changing ``BUSY``.

``INT_STATUS`` bits are set by the events below and cleared by writing 1.
When the unit sets a bit in the cycle that software clears it, the bit stays set.
``irq`` is high while any bit of ``INT_STATUS & INT_ENABLE`` is set.

.. list-table::
   :header-rows: 1

   * - Bit
     - Set when
   * - ``DONE``
     - a record is written for a descriptor with its interrupt request bit
   * - ``HALT``
     - the queue halts (``STATUS.HALTED`` rises)
   * - ``SEG_FAIL``
     - a record is written with a status of 0x10 or above
   * - ``LOSSLESS``
     - a lossless fault is found
   * - ``ECC_UNCORR``
     - an uncorrectable SECDED error is counted
   * - ``ECC_CORR``
     - a corrected SECDED error is counted

Rings
-----

Descriptor ring
~~~~~~~~~~~~~~~

The descriptor ring holds ``DQ_SIZE`` descriptors of 32 bytes from ``DQ_BASE``.
Software writes descriptors and then advances ``DQ_TAIL``.
The unit fetches while ``CTRL.ENABLE`` is set, ``STATUS.HALTED`` is clear, ``DQ_TAIL`` is below ``DQ_SIZE`` and ``DQ_HEAD`` differs from ``DQ_TAIL``.
Clearing ``CTRL.ENABLE`` stops further fetches only: a fetch already issued completes, consumed descriptors run to their records, and ``STATUS.HALTED`` stays clear.
When a fetch has returned both beats with OKAY, ``DQ_HEAD`` advances, modulo ``DQ_SIZE``, and the descriptor is consumed.
``DQ_HEAD`` holds its new value from the third cycle after the cycle of the fetch's last read beat, unless an abort is requested before then (section Abort).
Every consumed descriptor gets exactly one record.
A write of ``DQ_TAIL`` whose 32-bit data is ``DQ_SIZE`` or more is ignored.
Software may write ``DQ_TAIL`` at any time, including during a fetch; the new value is used from the next cycle and a fetch in progress is unaffected.

Completion ring
~~~~~~~~~~~~~~~

Records are written at ``CQ_BASE + 32 * CQ_HEAD`` strictly in descriptor order.
The ring is full when ``(CQ_HEAD + 1) mod CQ_SIZE`` equals ``CQ_TAIL``, and the unit then waits before writing the next record.
Jobs behind the waiting record stall in turn.
``CQ_HEAD`` advances when both beats of the record have their write response.
It holds its new value from the fourth cycle after the cycle of the record's last write response.
Software reads records from ``CQ_TAIL`` up to ``CQ_HEAD`` and then advances ``CQ_TAIL``.

Output ring
~~~~~~~~~~~

Encode streams are written into the output ring of ``OUT_SIZE`` bytes at ``OUT_BASE``.
Each stream starts at a 16-byte offset and wraps from the end of the ring to its start.
The last 16-byte beat of a stream is written whole, with zero bytes past the stream's end.
The unit keeps a fill pointer, the offset where the next stream starts.
At most ``OUT_SIZE - 16`` bytes are in use, counted as ``(fill - OUT_RPTR) mod OUT_SIZE``, and stream writes wait while a burst would exceed that.
A waiting stream holds no write channel, so records and decoded samples are still written.

A stream is committed when its record is written.
``OUT_WPTR`` then moves past it, rounded up to 16 bytes, and holds its new value from the fourth cycle after the cycle of the record's last write response, as ``CQ_HEAD`` does.
Software reads a committed stream from the record's offset and length and then advances ``OUT_RPTR`` past it.
A stream that fails (status 0x10 to 0x1F) is never committed, and the fill pointer returns to the end of the last stream that was kept, so the next stream reuses the space.
A write to ``OUT_RPTR`` while a stream waits for room takes effect from the next cycle.

Ring set-up
~~~~~~~~~~~

The base and size registers can be written only while ``CTRL.ENABLE`` is clear, and writes at other times are ignored.
Writing a ring's size register clears the unit-owned index of that ring (``DQ_HEAD``, ``CQ_HEAD``, or ``OUT_WPTR`` and the fill pointer).
A descriptor is fetched only while ``DQ_TAIL`` is below ``DQ_SIZE``, so a descriptor ring of size 0 is never fetched from, and a ring whose size was written at or below ``DQ_TAIL`` waits for the next write of ``DQ_TAIL``.
A completion ring of size 0 or 1 is always full.
``CQ_TAIL`` and ``OUT_RPTR`` are stored without a range check, and software must keep them inside the ring.

Operation
---------

Jobs
~~~~

An encode job passes through up to four stages.

.. list-table::
   :header-rows: 1

   * - Stage
     - Encode job
     - Decode job
   * - S1 ingest
     - first read of the source, forward transform, tree-order write into a coefficient buffer
     - not used
   * - S2 encode
     - coding, stream assembly and the stream write into the output ring, ending when every write response is in
     - not used
   * - S3 decode
     - the stream read back from the output ring and decoded into a reconstruction buffer
     - the stream read from its address and decoded
   * - S4 check
     - inverse transform and comparison with a second read of the source
     - inverse transform and the write of the decoded samples, ending when every write response is in

Each stage works on one segment at a time.
The unit fetches one descriptor at a time and holds at most eight consumed descriptors whose record write has not started.
With decode-back off an encode job ends after S2.
Records are written strictly in descriptor order, each only after every data write of its job has its response.

Descriptors are not ordered through memory.
A job may read its source before an earlier decode job has written its destination, so software must wait for a decode job's record before it queues a job that reads that job's destination.
Likewise the unit does not check that a decode job's stream lies outside the output ring's unconsumed region.

Errors
~~~~~~

A non-OKAY response on a segment's source read or stream write fails that segment (``READ_ERROR`` or ``WRITE_ERROR``).
Its stream is not committed and the next descriptor proceeds.
A failure of the decode-back of a stream that was written with OKAY responses is reported with a code from 0x20 and does not invalidate the stream.
A non-OKAY response on a descriptor fetch or a record write halts the queue with ``HALT_CODE`` 1 or 2, clears ``CTRL.ENABLE`` and sets ``INT_STATUS.HALT``.
A failed descriptor fetch does not advance ``DQ_HEAD``, so the same descriptor is fetched again when the queue is enabled.
Descriptors consumed before the failed fetch finish and get their records.
A record whose write failed is not counted in ``CQ_HEAD``, and no later record is written.
When the queue is enabled again the same record is written to the same slot.

When one job meets several faults, the record reports the first that applies in this order.

.. list-table::
   :header-rows: 1

   * - Job
     - Order of precedence
   * - encode
     - ``READ_ERROR`` on the first source read; ``WRITE_ERROR``; ``ECC_ERROR``; ``CHECK_READ_ERROR`` on the read-back; ``CHECK_STREAM_ERROR``; ``CHECK_ECC_ERROR``; ``CHECK_READ_ERROR`` on the second source read; ``LOSSLESS_FAULT``
   * - decode
     - the decoder's errors (``READ_ERROR``, ``HEADER_ERROR``, ``STREAM_ERROR``); ``ECC_ERROR``; ``WRITE_ERROR``; ``TRUNCATED``

The interrupt bits ``DONE``, ``SEG_FAIL`` and ``LOSSLESS`` and the counters ``CNT_DONE``, ``CNT_FAILED`` and ``CNT_LOSSLESS`` change for a record one cycle after ``CQ_HEAD`` advances for it, so they hold their new values from the fifth cycle after the cycle of the record's last write response.

Each read burst with a non-OKAY response on one or more of its beats adds 1 to ``CNT_RD_ERR``, and each write burst with a non-OKAY response adds 1 to ``CNT_WR_ERR``, whatever its requester (descriptor fetches and record writes included) and whether or not an abort drops its data.
``CNT_RD_ERR`` holds its new value from the second cycle after the cycle of the burst's last read beat, and ``CNT_WR_ERR`` from the second cycle after the cycle of the burst's write response.

SECDED corrects single-bit errors and detects double-bit errors in the coefficient and reconstruction buffers.
The encoder lanes read the coefficient buffer in S2, the decoder lanes read the reconstruction buffer in S3, and the inverse transform reads it in S4.
Each stage counts a corrected error once, at its first read that finds the error, in ``CNT_ECC_CORR``, and each count sets ``INT_STATUS.ECC_CORR``.

* The encoder lanes read a coefficient word many times, and S2 counts a word with a corrected error once.
  S2 counts at most four words in each of the ``LANES`` coefficient banks per segment, and errors in further words of that bank are corrected without a count.
  The lanes can read ahead past the budget cut, so whether S2 finds an error in a word that only the passes after the cut would read depends on timing.
* The decoder lanes write back every reconstruction word they read, with new check bits over the data as corrected, so an error that S3 finds is gone from the buffer.
* The inverse transform reads every reconstruction word once.
* A reconstruction word that the decoder lanes have not yet written in the segment, because none of its four coefficients has become significant, reads as zero without a check, so an error in it is not found.

The first uncorrectable error that a stage finds fails the segment, is counted in ``CNT_ECC_UNCORR`` and sets ``INT_STATUS.ECC_UNCORR``.
The stage then counts nothing more for that segment, although it runs to its end, and later stages do not run, so a segment counts at most one uncorrectable error.
When a stage finds both kinds, it counts the corrected errors that it found in clock cycles before the uncorrectable one, which depends on the order of its reads.
A corrected error that another lane finds in the same cycle as the uncorrectable one is not counted.
A double-bit error in a coefficient buffer fails the segment with ``ECC_ERROR``, and the next descriptor proceeds.

Record word 7 holds the corrected errors counted for the segment in S2, S3 and S4, saturating at 0xFFFF, for encode and decode jobs alike.
It is 0 in a record with a status from 0x10 to 0x1F, although ``CNT_ECC_CORR`` keeps the counts of that segment, and of an aborted one, made before it ended.
A stage that an abort ends counts no SECDED error from the second cycle after the cycle of the ``ABORT`` write's access phase, even one found by a read issued before then, so ``CNT_ECC_CORR``, ``CNT_ECC_UNCORR`` and ``INT_STATUS.ECC_CORR`` and ``ECC_UNCORR`` hold their final values for that stage from the third cycle.
A stage that finishes counts the errors found up to its last cycle, and the counters show them from the second cycle after it.

In a decode job the inverse transform checks each reconstruction buffer word when it reads it, which is before any sample computed from that word reaches the write path.
After a double-bit error the unit issues no further sample burst of that job.
The write address of every sample burst of the job is issued no later than the cycle in which ``INT_STATUS.ECC_UNCORR`` is set for the word.
Bursts issued before then complete, and the record is written after their responses.
Every byte that the job writes at the destination therefore holds the sample that a decode of the stream without the error gives, and every other byte of the destination is unchanged.
How many bytes are written depends on where the word lies, and can be none.
The record has status ``ECC_ERROR``, the tag and the decode-job bit, and every other field is 0, as for every status from 0x10 to 0x1F.
The error is counted in ``CNT_ECC_UNCORR`` and sets ``INT_STATUS.ECC_UNCORR``, the record is counted in ``CNT_FAILED`` and sets ``INT_STATUS.SEG_FAIL``, and the next descriptor proceeds.

Abort
~~~~~

Writing 1 to ``CTRL.ABORT`` sets ``STATUS.ABORTING``.
The unit stops fetching descriptors.
A fetch for which ``DQ_HEAD`` has not advanced when the abort is requested completes on the bus, and its descriptor is not consumed.
This is the case when the access phase of the ``ABORT`` write is at most two cycles after the cycle of the fetch's last read beat, and from three cycles the descriptor is consumed and gets an ``ABORTED`` record.
Bursts in flight complete and their data is dropped.
A decode job aborted while its samples are written leaves in its destination the bursts issued before the abort took effect, and the rest of the destination unchanged.

Every consumed descriptor without a record gets an ``ABORTED`` record, in descriptor order.
Like every record, an ``ABORTED`` record is written only after every data write that its job issued has its response.
These records wait for room in the completion ring like any other, and each sets ``INT_STATUS.DONE`` when its descriptor requests an interrupt.
A record whose write has started completes as it is, and when that write fails the record is written again as ``ABORTED``.
An abort with no consumed descriptor without a record writes no record.
An abort of a queue halted on a failed record write writes that record as ``ABORTED`` to the same slot, then the ``ABORTED`` records of the descriptors behind it.

``STATUS.ABORTING`` stays set until the last record has its write response and every burst that the unit issued on either AXI port has completed.
The fill pointer returns to ``OUT_WPTR``.
The unit then sets ``STATUS.HALTED`` with ``HALT_CODE`` 3, clears ``STATUS.ABORTING`` and ``CTRL.ENABLE``, and sets ``INT_STATUS.HALT``.
An abort is taken in any state of the queue, also with ``CTRL.ENABLE`` clear or with the queue halted, and a ``HALT_CODE`` of 1 or 2 becomes 3.
A record write that fails during an abort ends it as well: once every burst has completed the unit sets ``HALTED`` with ``HALT_CODE`` 2, clears ``ABORTING`` and ``CTRL.ENABLE`` and sets ``INT_STATUS.HALT``, and when ``ENABLE`` is set again the failed record and the ``ABORTED`` records behind it are written, from the same slot, before any descriptor is fetched.

Writing 1 to ``CTRL.ENABLE`` after a halt clears ``STATUS.HALTED`` and ``HALT_CODE`` and resumes fetching at ``DQ_HEAD``.
A ``CTRL`` write with ``ABORT`` set ignores its ``ENABLE`` bit.
When the unit clears ``ENABLE`` in the cycle of a software write to ``CTRL``, the unit's clear wins.

Reset
~~~~~

``rst_n`` resets the whole block, and work in flight is lost.
The AXI interconnect and the memory must be reset with it, because bursts in flight are abandoned.
While ``rst_n`` is low the block drives ``s_apb_pready``, ``m_axi_arvalid``, ``m_axi_awvalid`` and ``m_axi_wvalid`` low and holds ``m_axi_rready`` and ``m_axi_bready`` low.
Every register returns to its reset value.
An APB access in the first cycle after reset completes normally, and AXI traffic can start in that cycle.

Transform
---------

Level shift
~~~~~~~~~~~

Samples are level-shifted by subtracting 2^(B-1) before the forward transform.
The inverse transform adds 2^(B-1) back and clamps the result to 0 to 2^B - 1.

Levels and extension
~~~~~~~~~~~~~~~~~~~~

Each level lifts every row of the current LL region horizontally and then every column of it vertically.
The first level's region is the segment, 32 rows by W columns, and level k's region is ``32 >> (k-1)`` rows by ``W >> (k-1)`` columns.
After the horizontal pass the low-pass results fill the left half of each row and the high-pass results the right half.
After the vertical pass the low-pass results fill the top half of each column and the high-pass results the bottom half.
This gives the Mallat arrangement with bands LL, HL (top right), LH (bottom left) and HH (bottom right) at each level.
Because W is a multiple of 16, every length is even at every level.
Whole-sample symmetric extension is used at all four edges of the region at every level, so ``x[-1] = x[1]`` and ``x[N] = x[N-2]``, and nothing crosses the segment boundary.
The inverse transform runs the levels from L down to 1, each as the vertical inverse followed by the horizontal inverse.

5/3 filter
~~~~~~~~~~

The 5/3 filter is the reversible integer lifting of JPEG 2000 Part 1.
On a signal x of even length N with the extension above, the forward steps are

.. code-block:: text

   d[n] = x[2n+1] - floor((x[2n] + x[2n+2]) / 2)
   s[n] = x[2n]   + floor((d[n-1] + d[n] + 2) / 4)      with d[-1] = d[0]

and the inverse undoes them in the opposite order.
The round trip is exact.

9/7 filter
~~~~~~~~~~

The 9/7 filter uses fixed-point lifting.
Every node holds a two's complement value in units of 2^-8 of a sample, for both sample sizes.
The level-1 input is ``(x - 2^(B-1)) << 8``.
Each level has a DC gain of one, so the LL region handed to the next level is in the units of the samples.

Every multiply is rounded as ``R_f(c * v) = (c * v + 2^(f-1)) >>> f``, an arithmetic shift, where f is the fractional bits of the constant c.
The constants are 18-bit signed integers.

.. list-table::
   :header-rows: 1

   * - Constant
     - Integer
     - Fraction bits
     - Value
   * - alpha
     - -103948
     - 16
     - -1.5861206
   * - beta
     - -111111
     - 21
     - -0.0529819
   * - gamma
     - 115723
     - 17
     - 0.8828964
   * - delta
     - 116264
     - 18
     - 0.4435120
   * - P
     - 86634
     - 17 (forward LL), 16 (inverse HH)
     - 0.660965, 1.321930
   * - Q
     - 99152
     - 17 (forward HH), 16 (inverse LL)
     - 0.756470, 1.512939

alpha to delta lie within 4 LSB of the rounded ideal values and were chosen so that a flat segment transforms to LL coefficients only.
P times Q is ``2^33 - 224``, so a band scaled forward and back keeps its gain.

On a line with even samples e and odd samples o, and the extension of the section Levels and extension applied to every intermediate line, one forward level is

.. code-block:: text

   d1[n] = o[n]  + R16(alpha * (e[n]  + e[n+1]))
   s1[n] = e[n]  + R21(beta  * (d1[n-1] + d1[n]))
   d2[n] = d1[n] + R17(gamma * (s1[n] + s1[n+1]))
   s2[n] = s1[n] + R18(delta * (d2[n-1] + d2[n]))

with s2 the low-pass and d2 the high-pass result.
After the column pass of a level, ``LL := R17(P * LL)`` and ``HH := R17(Q * HH)``, and HL and LH are not scaled.
The scaled LL region is the next level's input.
This makes the subbands orthonormal, so one integer unit of a coefficient weighs the same in every band.
A level-k HL, LH or HH coefficient is ``R_(9-k)`` of its node, and the LL coefficient after L levels is ``R_(8-L)`` of its node.
The largest coefficient magnitude is below 27.2 times 2^(B-1), which fits ``mag_bits(B)``.

The inverse transform shifts each coefficient back (``c << (9-k)`` for details, ``c << (8-L)`` for LL).
At each level k from L down to 1 it scales ``LL := R16(Q * LL)`` and ``HH := R16(P * HH)``, lifts every column and then every row with

.. code-block:: text

   s1[n] = s2[n] - R18(delta * (d2[n-1] + d2[n]))
   d1[n] = d2[n] - R17(gamma * (s1[n] + s1[n+1]))
   e[n]  = s1[n] - R21(beta  * (d1[n-1] + d1[n]))
   o[n]  = d1[n] - R16(alpha * (e[n]  + e[n+1]))

and the sample is ``R8(v) + 2^(B-1)``, clamped.

Inverse saturation
~~~~~~~~~~~~~~~~~~

A decode job can be given any stream that passes the header and length checks, so the inverse transform of both filters saturates its inputs to keep every node within its width.
Each decoded coefficient is saturated to ``±(2^m - 1)`` with m the coefficient limit of its band, and the LL region reconstructed at each level k of 2 or more is saturated to the LL-region limit, both from the tables of the section Node widths.
Saturation can change values reconstructed from a prefix of a real segment's stream.

Node widths
~~~~~~~~~~~

.. include:: widths.rst

Tree order
----------

Blocks
~~~~~~

The segment is cut into blocks of 2^L by 2^L coefficients, numbered row-major over ``32 >> L`` block rows of ``W >> L`` blocks, so there are ``nblocks = 32W / 4^L`` blocks.
The coefficients of one block form one spatial-orientation tree of 4^L nodes.
The block holds, for each level k and detail band, the coefficients whose band position (r, c) satisfies ``r >> (L-k)`` = block row and ``c >> (L-k)`` = block column, and the single LL coefficient of its position at level L.
They are placed in the block's own 2^L by 2^L Mallat arrangement, with LL at (0, 0) and level k's HL band at rows 0 to ``2^(L-k) - 1`` and columns ``2^(L-k)`` to ``2^(L-k+1) - 1``, its LH band below the LL and HL region's left part, and its HH band diagonally.
Node m is the Morton index of the coefficient's position (y, x) in that arrangement, with the bits of y at the odd positions of m and the bits of x at the even positions.
Node 0 is the LL coefficient, and nodes 1, 2 and 3 are the coarsest HL, LH and HH coefficients.
For m of 1 or more, the children of node m are the nodes 4m to 4m+3.

This is the one-dimensional addressing of "Efficient Address Generation Sub System for SPIHT based Memory-Efficient Image Compression Scheme", section 1.2, in which the children of a node sit at consecutive addresses reached by a shift and an increment.
A quad q is the four nodes 4q to 4q+3, and a block has ``Q = 4^(L-1)`` quads.
Quad 0 holds the LL node and the three coarsest detail nodes.
For q of 1 or more, quad q holds the children of node q, which are a 2 by 2 group of one band.

Sub-streams
~~~~~~~~~~~

Block b belongs to sub-stream ``v = (sum of the base-4 digits of b) mod 4`` as local block ``i = b div 4``.
Each group of four consecutive blocks gives one block to each sub-stream, and a sub-stream owns at most one block of the last partial group.
``n_v`` is the number of blocks of sub-stream v, and ``S = ceil(nblocks / 4)`` is the largest of them.
A sub-stream can own no block (W = 16 at L = 4 gives two blocks).

Buffer address
~~~~~~~~~~~~~~

A coefficient buffer word holds one quad, nodes 4q to 4q+3 from the low bits up, each as sign and magnitude, followed by 8 SECDED check bits.
The word for (v, i, q) is in bank ``v mod LANES`` at address ``((v div LANES) * S + i) * Q + q``.
The map from band position to (v, i, node) is a bijection.

Max-plane tables
~~~~~~~~~~~~~~~~

``bitlen(x)`` is the number of bits of ``|x|``, 0 for zero.
For each quad index q of a block, the table holds two 5-bit values.

.. list-table::
   :header-rows: 1

   * - Entry
     - dmax(q)
     - gmax(q)
   * - q = 0
     - largest bitlen of nodes 1 to 4^L - 1
     - largest bitlen of nodes 4 to 4^L - 1 (0 when L = 1)
   * - q of 1 or more
     - largest bitlen of the descendants of node q
     - largest bitlen of the grandchildren of node q and below (0 when there are none)

``n_top`` is the largest bitlen in the segment.
The coder does not use the values of entry 0.

Coding
------

State
~~~~~

Each sub-stream has one state entry per quad index of each of its blocks, and one group-set entry per group of its blocks.

An entry holds a set state and four significance bits ``sig[3:0]``, one per node of the quad.
For q of 1 or more, the set state of entry q describes the set D(q), the descendants of node q, and the set L(q), which is D(q) without the children of node q.
Entry 0 describes no set, and its set state is ``IDLE`` for the whole segment.

The local blocks of sub-stream v are taken four at a time.
Group g holds local blocks 4g to ``min(4g+3, n_v - 1)``, so a sub-stream has ``G_v = ceil(n_v / 4)`` groups and its last group can hold one to three blocks.
A sub-stream with no blocks has no groups.
Each group has three group sets, one per detail band β (1 for HL, 2 for LH and 3 for HH).
Group set (g, β) covers node β and the set D(β) of every block of group g, and its L set is the union of those D(β) sets.
At L = 1 the sets D(β) are empty.

.. list-table::
   :header-rows: 1

   * - Set state
     - Entry q of 1 or more
     - Group set (g, β)
   * - ``IDLE``
     - D(q) is not yet in the list of insignificant sets
     - not used
   * - ``TYPE_A``
     - D(q) is insignificant
     - the nodes β of the group and their descendants are insignificant
   * - ``TYPE_B``
     - D(q) was split, and L(q) is insignificant
     - the nodes β were tested, and the L set is insignificant
   * - ``DONE``
     - L(q) was split, or q has no grandchildren and D(q) was split
     - the L set was split, or L = 1 and the nodes β were tested

At the start of a segment every group set is ``TYPE_A``, every entry is ``IDLE`` and every significance bit is clear.
Node 0 of every block is reached from the start.
Node β of local block i is reached once group set (i div 4, β) has left ``TYPE_A``.
For q of 1 or more, the nodes of quad q are reached once entry q has left ``TYPE_A``.
A node that is reached and not significant is in the list of insignificant pixels, and a significant node is in the list of significant pixels.
Entries 1 to 3 are made ``TYPE_A`` only by the group set of their band, and an entry q of 4 or more only by entry q div 4.

Each node is in exactly one state, a significance bit is never cleared, and a set state only moves forward from ``IDLE`` through ``TYPE_A`` and possibly ``TYPE_B`` to ``DONE``.

The group sets use two maxima per group and band, taken over the blocks of the group.

* ``gd(g, β)`` is the largest of bitlen(node β) and dmax(β).
* ``gg(g, β)`` is the largest dmax(β), and is used only when L is 2 or more.

dmax(β) is entry β of the block's max-plane table, and 0 when L = 1.

Each lane keeps the group-set states of its sub-streams in a 1R1W RAM beside its state table, one word per group with three 2-bit states.
The group table is initialised lazily at the start of every segment, like the state table, so no segment sees the states of the one before.
An encoder lane also keeps gd and gg for each group and band.
It computes them before the first pass of the segment from the quad-0 coefficient word and max-plane entries 1 to 3 of each block.

A lane can leave entries 1 to 3 stored as ``IDLE`` when their group set splits, and read entry β of block i as ``TYPE_A`` while it is stored ``IDLE`` and group set (i div 4, β) is ``DONE``.
A group split then writes only the group word, because entries 0 to 3 of a block share one table word.
The state described in this section is the state read this way.

Encoder lane summaries
~~~~~~~~~~~~~~~~~~~~~~

An encoder lane finds the next table word with work through a two-level summary of both of its tables, searched by one search.
The kinds of work are refinement and sorting work of state words, and root refinement, root sorting and group-set work of group words.
The first level has one bit per table word and kind.
It sits in one 1R1W RAM per table, with one word per chunk of 64 table words that holds every kind of the chunk, and each RAM has a second copy that the updates read.
The second level has one bit per chunk, kind and level phase (one per chunk for the group kinds) in flip-flops, and it is set whenever the chunk holds work for that phase.
The written bits of the state words stay in flip-flops.
A first-level word not written since the start of the segment reads as empty, so nothing left in the RAM from an earlier segment or from power-up is taken as work.

The lane fetches the first-level words of the chunks with work into a queue of six words, in the order of the phases of the part and up to one phase ahead of the search, and the search looks for the next word in the two oldest of them.
A table word's write-back is merged into its chunk's first-level word by read-modify-write in the clock after it, and a read of a word written in the same clock takes the written word.
A split sets its child word's bit in the second level and in every queued word of its chunk when it is decided, and reaches the RAM with the write-back of its record.
The fetch of a sorting level phase stops at the chunk of the first child that an undecided split of the phase before can still set, or that a word of the phase before not yet searched can set, and fetches that chunk even when it holds no work yet.
The fetch of any phase also waits, as the search does, for the write-backs of the part before that the phase reads.

The summaries change neither the order of visits nor any stream bit, and a change of chunk costs no clock.

Decoder lane summaries
~~~~~~~~~~~~~~~~~~~~~~

A decoder lane finds the next table word with work through a two-level summary, one for each kind of work it searches.
The kinds are refinement and sorting work of state words, and refinement, root and group-set work of group words.
The first level has one bit per table word and sits in a 1R1W RAM of 64-bit words, one word per chunk of 64 table words.
The second level has one bit per chunk and level phase (one per chunk for the group kinds) in flip-flops, and it is set whenever the chunk holds work for that phase.
The per-word written bits of the state and group tables stay in flip-flops.
A first-level word not written since the start of the segment reads as all zeros, or as all ones for root and group-set work, so nothing left in the RAM from an earlier segment or from power-up is taken as work.

The lane holds one first-level word of each kind in a register and applies the updates of its decisions there.
An update to another chunk waits in a queue of pending sets and clears, one entry per chunk, and is merged into the RAM by read-modify-write.
A word that the search leaves is written back from its register, and a read of a chunk takes a pending write-back or queued entry of that chunk into account.
Each kind that the search is not using loads the chunk where its first phase of a part begins, from the start of the part, or earlier once the search of the part before has ended and the part's header is waiting.
The lane also reads ahead the first-level words of the next two chunks with work of the kind it searches, and near the end of a level phase the first chunk of the table, where the next level phase begins.
A word read ahead takes the updates to its chunk like the held word, its queued entry stays until the search reaches the chunk, and it then becomes the held word.

The search keeps one decision per clock inside a chunk.
Moving on to a chunk that the lane neither holds nor has read ahead costs 2 clocks without a new word, or 3 in a sorting level phase while words of the phase before are still undecided.
A phase whose first chunk is not held costs the same when it starts.
These clocks are hidden when the words already fetched carry enough decisions, so only sparse sweeps with about one decision per chunk lose them.

Passes
~~~~~~

Coding runs one pass per bit plane n, from n_top - 1 down to the final plane f.
There is no pass when f is n_top or more.
In each pass each sub-stream runs its refinement step and then its sorting step.
Each sub-stream writes its own bit string for the pass, called its part.

The sorting step visits the sub-stream in three phases.

1. Root phase: entry 0 of local blocks i = 0 to ``n_v - 1``.
2. Group phase: groups g = 0 to ``G_v - 1``, and within a group the bands β = 1, 2 and 3.
3. Level phases k = 1 to L - 1: local blocks i = 0 to ``n_v - 1``, and within a block the entries ``4^(k-1)`` to ``4^k - 1`` in ascending order.

The refinement step visits the root phase and the level phases in the same order.
Within an entry the nodes are taken in the order j = 0 to 3, and within a group set the blocks of the group in ascending order.
An entry that a split makes ``TYPE_A`` lies in a later phase of the same pass and is visited in that pass.
Group sets activate entries 1 to 3, which are in level phase 1, and an entry in level phase k activates entries in level phase k + 1.
At L = 1 there are no level phases.

In the refinement step, an entry emits bit n of ``|c|`` for each node ``4q+j`` whose significance bit was set before the pass.

To test a node, the coder emits 1 if ``|c| >= 2^n`` and 0 otherwise.
After a 1 it emits the sign (1 for negative) and sets the node's significance bit.

In the root phase of the sorting step, entry 0 of block i tests node 0 if it is not significant.
It then tests, in the order β = 1 to 3, each node β that is reached and not significant.
Because the group phase follows, a node β is tested here only when its group set left ``TYPE_A`` in an earlier pass.

In the group phase, group set (g, β) does the following in order.

1. If it is ``TYPE_A``, it emits 1 if ``gd(g, β) > n`` and 0 otherwise.
   After a 1 it tests node β of each block of the group, and then becomes ``TYPE_B`` when L is 2 or more and ``DONE`` when L is 1.
2. If it is ``TYPE_B``, including a group set that has just become ``TYPE_B`` in step 1, it emits 1 if ``gg(g, β) > n`` and 0 otherwise.
   After a 1 it becomes ``DONE``, and entry β of every block of the group becomes ``TYPE_A``.

In the level phases, entry q does the following in order.

1. It tests each node ``4q+j`` that was reached before this visit and is not significant.
2. If the entry is ``TYPE_A``, it emits 1 if ``dmax(q) > n`` and 0 otherwise.
   After a 1 it tests nodes ``4q`` to ``4q+3``, and the entry becomes ``TYPE_B`` if q is below ``4^(L-2)`` (it has grandchildren) and ``DONE`` if not.
3. If the entry is ``TYPE_B``, including an entry that has just become ``TYPE_B`` in step 2, it emits 1 if ``gmax(q) > n`` and 0 otherwise.
   After a 1 the entry becomes ``DONE`` and entries ``4q`` to ``4q+3`` become ``TYPE_A``.

Because refinement comes first, every node refined in plane n was significant before plane n.
The fixed per-entry tables in place of linked lists, and the refinement step ahead of the sorting step, follow the same paper's modified SPIHT (abstract and section 1.2).
The group sets play the part of classic SPIHT's sets at the roots, and a band that is quiet across the blocks of a group costs one bit per plane.
A decision is one significance, refinement or set bit together with the sign that may follow it.

Stream format
-------------

A stream is a 16-byte header, the body and a 4-byte CRC.

Header
~~~~~~

.. list-table::
   :header-rows: 1

   * - Byte
     - Bits
     - Field
   * - 0 to 1
     - 15:0
     - sync word 0x5A1C
   * - 2
     - 7:0
     - format version 2
   * - 3
     - 0
     - filter, 0 for 5/3 and 1 for 9/7
   * - 3
     - 3:1
     - levels L
   * - 3
     - 4
     - sample bits, 0 for 12 and 1 for 16
   * - 3
     - 7:5
     - 0
   * - 4 to 5
     - 15:0
     - width W
   * - 6 to 7
     - 15:0
     - band
   * - 8 to 9
     - 15:0
     - tag
   * - 10
     - 4:0
     - n_top, bits 7:5 zero
   * - 11
     - 4:0
     - final plane f, bits 7:5 zero
   * - 12 to 15
     - 31:0
     - byte budget, 0 for none

Body
~~~~

Body bits are packed into bytes most significant bit first.
Each pass is written as a width code of c bits, four length fields of w_p bits for sub-streams 0 to 3, and then the parts of sub-streams 0 to 3 back to back without padding.
The width code holds w_p, and each length field holds the number of bits of its part, both most significant bit first.
In a whole pass w_p is ``bitlen(max(L_0, L_1, L_2, L_3))``, where L_v is the length of part v, so a pass whose parts are all empty has w_p = 0 and no field bits.

The largest part that sub-stream v can emit in one pass is

* ``T(L) = 2 * 4^L + (4^(L-1) - 1) + (4^(L-2) - 1 when L >= 2, else 0)`` bits per block, which is two per coefficient, one per D set of entries 1 to Q - 1 and one per L set of entries 1 to ``4^(L-2) - 1``,
* ``U(L) = 6`` bits per group when L >= 2 and 3 when L = 1, which is one TYPE_A and one TYPE_B test of each group set,
* ``P_v = n_v * T(L) + G_v * U(L)``.

The geometry bound is ``w = bitlen(S * T(L) + ceil(S / 4) * U(L))``, and the width code has ``c = bitlen(w)`` bits.
A lane buffer holds at least one part of ``P_v`` bits, and the decoder checks the length fields against it.
The first pass of a segment whose coefficient magnitudes are all from 32 to 63 emits exactly ``P_v`` bits in every sub-stream.

.. list-table::
   :header-rows: 1

   * - Segment
     - T(L)
     - largest P_v
     - w
     - c
   * - 32 by 2048, L = 4
     - 590
     - 37,856
     - 16
     - 5
   * - 32 by 1024, L = 4
     - 590
     - 18,928
     - 15
     - 4
   * - 32 by 128, L = 4
     - 590
     - 2,366
     - 12
     - 4
   * - 32 by 2048, L = 1
     - 8
     - 35,840
     - 16
     - 5

After the last pass the body is padded with zero bits to a byte boundary.
The CRC-32 of header and body, as zlib computes it, follows as four bytes, least significant byte first.

Byte budget
~~~~~~~~~~~

The budget counts every byte of the stream, header and CRC included, and 0 means no budget.
Without a budget every pass is whole.
With a budget the body room is ``8 * (budget - 20)`` bits, and R' is the room left at the start of a pass.
A pass is whole when it fits, that is when ``c + 4 * w_p + L_0 + L_1 + L_2 + L_3 <= R'``.

The first pass that does not fit is the cut pass.
Its width w_c and part room R depend on R' alone.

* w_c is the smallest width w' from 0 with ``R' - c - 4w' < 2^w'``, but at most w.
* ``R = R' - c - 4 * w_c``.

The cut pass has width code w_c.
Sub-stream 0 gets ``l_0 = min(L_0, R)`` bits, sub-stream 1 gets ``l_1 = min(L_1, R - l_0)`` bits, and so on.
The fields hold l_0 to l_3, each part is cut to its first l_v bits, and the parts fill exactly R bits.
Because w_c and R are known when the pass starts, no lane has to emit more than ``R + 4 * (w_c - 1)`` bits of a pass, and a pass whose parts total more than that is cut.
When R is negative, the room left is filled with zero bits and the pass is ignored by the decoder.
A whole pass always has R of 0 or more, because its parts hold at least four bits (a sub-stream that owns a block emits one bit for node 0 and at least one for each band in every pass).

After a cut pass or an ignored pass the body is ``budget - 20`` bytes and the stream exactly ``budget`` bytes.
A stream whose final pass is whole is not cut, and it can be shorter than the budget.

A pass that is whole at one budget is whole at every larger budget, and R never decreases when R' grows by 8.
Setting aside header bytes 12 to 15, every width code and length field, the zero fill of an ignored pass, the final padding and the CRC, the parts of the stream at one budget are a bit prefix of the parts of the stream at any larger budget and of the stream without a budget.

Decoding
~~~~~~~~

A decoder is given the stream and the number of bytes available, A.
The header is checked first.

* A is at least 16.
* The sync word and version match, and the reserved bits of bytes 3, 10 and 11 are zero.
* W is a multiple of 16 from 16 to ``MAX_COLUMNS``, and for a decode job the row length is at most the destination stride.
* L is 1 to 4.
* The sample bits are 12, or 16 where ``SAMPLE_BITS`` is 16.
* n_top is at most ``mag_bits(B)`` and f at most ``mag_bits(B) - 1``.
* The budget is 0 or at least 20.

A failed check gives ``HEADER_ERROR``, and nothing is written at the destination.
When f is n_top or more the body is empty and every coefficient decodes to zero.

The body ends at the first of these points: ``budget - 20`` bytes when the budget is not 0, the end of the final plane's pass rounded up to a byte, and the available length (A - 4 when the complete-stream flag is set).

With a budget, the decoder computes R', w_c and R at the start of each pass from the header's budget and the bits read so far.
When R is negative the pass is ignored and the body ends.
The decoder does not need to tell a whole pass from a cut pass, because each part ends at its length or at the end of the body, whichever comes first.
A width code above w gives ``STREAM_ERROR``, and so does a length field above ``P_v`` of its sub-stream.
After the first bit of a part that is missing, the sub-stream decodes nothing more in that pass.
A significance bit of 1 whose sign bit is missing is not applied, so the coefficient stays insignificant.
A set bit counts on its own.
A pass whose width code or fields are cut by the end of the body is ignored.
A cut pass whose fields were read counts as present for the last plane coded, even when every part length is 0.
The decoder never reads a 16-byte beat beyond the one that holds the last available byte.

When the complete-stream flag is set, the last four available bytes are the CRC.
It is checked before any sample is written, and a mismatch gives ``STREAM_ERROR``.
The body must then end exactly where the CRC starts, and otherwise the result is ``STREAM_ERROR`` as well.
With the flag set, an available length from 16 to 19 bytes leaves no room for the CRC and gives ``STREAM_ERROR``.
Decode-back always works this way, with A the length of the stream that was written.

When the flag is clear and the body ended at the budget or at the final pass with four CRC bytes inside A, the CRC is checked in the same way.
Otherwise the stream is a prefix, decoded as far as it goes, and the record reports ``TRUNCATED``.

Reconstruction
~~~~~~~~~~~~~~

A significant coefficient whose magnitude bits are known down to plane p is reconstructed as those bits plus 2^(p-1), or exactly when p is 0.
p is the plane of the last pass in which the coefficient was coded, by a significance or a refinement bit.
A coefficient that its sub-stream did not reach in the last, partial pass keeps the p of the pass before.
Coefficients that are not significant decode to zero.
The same value results when the reconstruction is updated in place: a coefficient found significant in plane n becomes ``2^n + 2^(n-1)`` (1 when n is 0), and a refinement bit b in plane n adds ``2^(n-1)`` when b is 1 and subtracts it when b is 0, except that in plane 0 a bit of 1 keeps the value and a bit of 0 subtracts 1.
The reconstructed coefficients are inverse transformed, shifted back and clamped.

Quality figures
~~~~~~~~~~~~~~~

For an encode job with decode-back the record carries the largest absolute difference and the sum of squared differences between the decoded samples and the second read of the source, over all 32 W samples.
A segment is lossless when it uses the 5/3 filter, its final plane is 0 and it was not cut.
Any difference in a lossless segment is a lossless fault: status ``LOSSLESS_FAULT``, ``CNT_LOSSLESS`` and ``INT_STATUS.LOSSLESS``.
A reconstruction word with an uncorrectable error in decode-back is used with its data bits as stored, so the record's quality figures include the error, and ``CNT_LOSSLESS`` and ``INT_STATUS.LOSSLESS`` change only with a record of status ``LOSSLESS_FAULT``.

Concurrent requests
-------------------

The table gives the outcome wherever two requests can meet on one register, address or resource.

.. list-table::
   :header-rows: 1

   * - Requests that meet
     - Outcome
   * - an APB write of ``DQ_TAIL`` while a descriptor is fetched
     - the fetch completes, and the new tail is used from the next cycle
   * - an APB write of ``CQ_TAIL`` while the unit waits on a full completion ring
     - the record is written from the next cycle
   * - an APB write of ``OUT_RPTR`` while a stream waits for room
     - the room is recomputed from the next cycle
   * - a W1C write of an ``INT_STATUS`` bit that the unit sets in the same cycle
     - the bit stays set
   * - a counter write in the cycle of a counted event
     - the counter reads 1
   * - abort while a record is being written
     - that record completes unchanged, and later consumed descriptors get ``ABORTED`` records
   * - abort while a descriptor fetch is outstanding
     - the fetch completes on the bus, and the descriptor is not consumed
   * - a record write that fails during an abort
     - the abort ends with ``HALT_CODE`` 2, and the record is written again when ``ENABLE`` is set
   * - abort while bursts are in flight
     - the bursts complete, read data is dropped and write responses are collected
   * - a stream waiting for ring room and a record or sample write
     - the record or sample write proceeds, because arbitration is per burst and a waiting stream holds no channel
   * - a decode job's sample writes and the next encode job's stream writes
     - both proceed, interleaved burst by burst, and the order between them is free
   * - a job reading memory that an earlier job writes
     - the order is free, and software must order such jobs by records
   * - ``rst_n`` in the middle of a burst
     - the burst is abandoned, and the interconnect must be reset with the block
