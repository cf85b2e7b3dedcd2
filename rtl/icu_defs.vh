`ifndef ICU_DEFS_VH
`define ICU_DEFS_VH

// bus widths
`define ICU_AXI_ADDR_BITS 32
`define ICU_AXI_DATA_BITS 128
`define ICU_AXI_STRB_BITS 16
`define ICU_AXI_ID_BITS 4
`define ICU_AXI_MAX_BEATS 16
`define ICU_APB_ADDR_BITS 12

// segment geometry
`define ICU_SEG_ROWS 32
`define ICU_MAX_LEVELS 4
`define ICU_WIDTH_BITS 12
`define ICU_PLANE_BITS 5
`define ICU_SECDED_BITS 8
`define ICU_MAXPLANE_BITS 10
`define ICU_PART_BITS 24

// register offsets
`define ICU_REG_ID 12'h000
`define ICU_REG_VERSION 12'h004
`define ICU_REG_BUILD 12'h008
`define ICU_REG_CTRL 12'h010
`define ICU_REG_STATUS 12'h014
`define ICU_REG_INT_STATUS 12'h018
`define ICU_REG_INT_ENABLE 12'h01C
`define ICU_REG_DQ_BASE 12'h020
`define ICU_REG_DQ_SIZE 12'h024
`define ICU_REG_DQ_HEAD 12'h028
`define ICU_REG_DQ_TAIL 12'h02C
`define ICU_REG_CQ_BASE 12'h030
`define ICU_REG_CQ_SIZE 12'h034
`define ICU_REG_CQ_HEAD 12'h038
`define ICU_REG_CQ_TAIL 12'h03C
`define ICU_REG_OUT_BASE 12'h040
`define ICU_REG_OUT_SIZE 12'h044
`define ICU_REG_OUT_WPTR 12'h048
`define ICU_REG_OUT_RPTR 12'h04C
`define ICU_REG_CNT_ECC_CORR 12'h050
`define ICU_REG_CNT_ECC_UNCORR 12'h054
`define ICU_REG_CNT_RD_ERR 12'h058
`define ICU_REG_CNT_WR_ERR 12'h05C
`define ICU_REG_CNT_LOSSLESS 12'h060
`define ICU_REG_CNT_DONE 12'h064
`define ICU_REG_CNT_FAILED 12'h068

// identity
`define ICU_ID_VALUE 32'h49435531
`define ICU_VERSION_VALUE 32'h00010000

// BUILD fields
`define ICU_BUILD_LANES 3:0
`define ICU_BUILD_SPC 7:4
`define ICU_BUILD_SAMPLE_BITS 12:8
`define ICU_BUILD_MAX_COLUMNS 27:16

// CTRL fields
`define ICU_CTRL_ENABLE 0
`define ICU_CTRL_ABORT 1

// STATUS fields
`define ICU_STATUS_BUSY 0
`define ICU_STATUS_HALTED 1
`define ICU_STATUS_ABORTING 2
`define ICU_STATUS_HALT_CODE 11:8

// halt codes
`define ICU_HALT_NONE 4'd0
`define ICU_HALT_FETCH_ERROR 4'd1
`define ICU_HALT_RECORD_ERROR 4'd2
`define ICU_HALT_ABORTED 4'd3

// interrupt bits
`define ICU_INT_DONE 0
`define ICU_INT_HALT 1
`define ICU_INT_SEG_FAIL 2
`define ICU_INT_LOSSLESS 3
`define ICU_INT_ECC_UNCORR 4
`define ICU_INT_ECC_CORR 5
`define ICU_INT_BITS 6

// descriptor: 32 bytes, word 0 fields
`define ICU_DESC_BYTES 32
`define ICU_DESC_TYPE 1:0
`define ICU_DESC_FILTER 2
`define ICU_DESC_LEVELS 5:3
`define ICU_DESC_BITS16 6
`define ICU_DESC_DECODE_BACK 7
`define ICU_DESC_IRQ 8
`define ICU_DESC_COMPLETE 9
`define ICU_DESC_TAG 31:16
// word 1
`define ICU_DESC_WIDTH 11:0
`define ICU_DESC_BAND 31:16
// word 5 (encode)
`define ICU_DESC_FINAL_PLANE 4:0

// job types
`define ICU_JOB_ENCODE 2'd0
`define ICU_JOB_DECODE 2'd1

// completion record: 32 bytes, word 0 fields
`define ICU_REC_BYTES 32
`define ICU_REC_TAG 15:0
`define ICU_REC_STATUS 23:16
`define ICU_REC_DECODE_JOB 24
`define ICU_REC_CUT 25
`define ICU_REC_LOSSLESS 26
`define ICU_REC_DECODE_BACK 27
// word 3
`define ICU_REC_N_TOP 4:0
`define ICU_REC_LAST_PLANE 12:8
`define ICU_REC_CUT_SUB 18:16
// word 7
`define ICU_REC_SSE_HIGH 15:0
`define ICU_REC_CORRECTED 31:16

// cut sub-stream codes
`define ICU_CUT_IN_FIELDS 3'd4
`define ICU_CUT_NONE 3'd7

// record status codes
`define ICU_ST_OK 8'h00
`define ICU_ST_TRUNCATED 8'h01
`define ICU_ST_DESC_ERROR 8'h10
`define ICU_ST_READ_ERROR 8'h11
`define ICU_ST_WRITE_ERROR 8'h12
`define ICU_ST_HEADER_ERROR 8'h13
`define ICU_ST_STREAM_ERROR 8'h14
`define ICU_ST_ECC_ERROR 8'h15
`define ICU_ST_ABORTED 8'h16
`define ICU_ST_LOSSLESS_FAULT 8'h20
`define ICU_ST_CHECK_READ_ERROR 8'h21
`define ICU_ST_CHECK_ECC_ERROR 8'h22
`define ICU_ST_CHECK_STREAM_ERROR 8'h23

// stream header: 16 bytes
`define ICU_HDR_BYTES 16
`define ICU_HDR_SYNC 16'h5A1C
`define ICU_HDR_VERSION 8'd2
`define ICU_CRC_BYTES 4
`define ICU_MIN_BUDGET 20
// header byte 3 fields
`define ICU_HDR_FILTER 0
`define ICU_HDR_LEVELS 3:1
`define ICU_HDR_BITS16 4

// coder set states
`define ICU_SET_IDLE 2'd0
`define ICU_SET_TYPE_A 2'd1
`define ICU_SET_TYPE_B 2'd2
`define ICU_SET_DONE 2'd3

// subbands
`define ICU_BAND_LL 2'd0
`define ICU_BAND_HL 2'd1
`define ICU_BAND_LH 2'd2
`define ICU_BAND_HH 2'd3

// read dma sample modes
`define ICU_RD_MODE_RAW 2'd0
`define ICU_RD_MODE_12 2'd1
`define ICU_RD_MODE_16 2'd2

`endif
