"""Top-level run of a synthesized netlist: one encode job with decode-back, checked against the model."""

import cocotb

from icu_tb.flows import bring_up, segment

WIDTH = 16
BUDGET = 200


@cocotb.test()
async def gate_encode_decode_back(dut):
    env, driver = await bring_up(dut)
    start = env.cycle

    # a 9/7 job cut at its budget, so that the decode-back measures a nonzero error
    job = driver.encode_job(segment(env, "texture", WIDTH), filt="97", levels=3, budget=BUDGET)
    driver.expect(job)
    env.check(job.expected.fields["cut"] == 1 and job.expected.fields["max_err"] > 0,
              "the model does not cut the job at its budget")
    await driver.run([job], 400_000)

    env.check(job.record is not None and job.record.decode_back == 1, "no decode-back record")
    await driver.check_final_pointers()
    env.log.warning("gate: job 0x%x, status 0x%02x, %d bytes, max error %d, squared error %d, %d cycles",
                    job.tag, job.record.status, job.record.length, job.record.max_err, job.record.sse,
                    env.cycle - start)
    env.finish()
