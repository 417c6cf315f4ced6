#!/usr/bin/env python3
import pathlib
import sys

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parents[1] / "top_ldpc"))
import ldpc_top_cases as cases  # noqa: E402

job = cases.job

ONE = dict(bg=2, z=64, kprime=600, e=[1600], snr_db=0.0)
THREE = dict(bg=2, z=64, kprime=600, num_cb=3, e=[1600, 1604, 1598], snr_db=0.0)

# Each stopped job is followed by a clean one, which the test announces on another ring together
# with it, except after a timeout. The action is KIND_AREA, with KIND one of abort, timeout,
# slverr and decerr, and AREA one of llr (every input), llr1 and llr2 (the inputs of one code
# block), harqrd1, harqwr, outlast (the last output byte) and result (the last code-block entry).
CASES = {
    "faults": [
        job(name="abort_in_loader", **THREE, action="abort_llr"),
        job(name="clean_1", **ONE),
        job(name="abort_second_load", **THREE, action="abort_llr1"),
        job(name="clean_2", **ONE),
        job(name="abort_in_loader_harq", tb="h", harq=1, wr_buf=0, **ONE, action="abort_llr"),
        job(name="clean_3", **ONE),
        job(name="timeout_in_loader", **THREE, action="timeout_llr"),
        job(name="clean_4", **ONE),
        job(name="abort_last_output", **THREE, action="abort_outlast"),
        job(name="clean_5", **ONE),
        job(name="abort_last_result", **THREE, action="abort_result"),
        job(name="clean_6", **ONE),
        job(name="second_input_slverr", **THREE, action="slverr_llr1"),
        job(name="clean_7", **ONE),
        job(name="third_input_decerr", **THREE, action="decerr_llr2"),
        job(name="clean_8", **ONE),
        job(name="first_harq_write_slverr", tb="h", harq=1, wr_buf=1, **ONE, action="slverr_harqwr"),
        job(name="clean_9", **ONE),
        job(name="last_output_slverr", **THREE, action="slverr_outlast"),
        job(name="clean_10", **ONE),
        job(name="first", tb="m", harq=1, wr_buf=2, **THREE),
        job(name="second_harq_read_decerr", tb="m", rv=2, harq=2, rd_buf=2, wr_buf=3, **THREE,
            action="decerr_harqrd1"),
        job(name="clean_11", **ONE),
    ],
}

# Jobs of three code blocks stopped after the first code block has finished: the inputs of the
# third block are held back (llr2) while the job is aborted, runs into JOB_TIMEOUT or meets
# SLVERR there, or the last output byte meets DECERR. Each is followed by a clean job.
CASES["stopped"] = [
    job(name="abort_after_block", **THREE, action="abort_llr2"),
    job(name="clean_1", **ONE),
    job(name="abort_after_block_harq", tb="s", harq=1, wr_buf=0, **THREE, action="abort_llr2"),
    job(name="clean_2", **ONE),
    job(name="timeout_after_block", **THREE, action="timeout_llr2"),
    job(name="clean_3", **ONE),
    job(name="slverr_after_block", **THREE, action="slverr_llr2"),
    job(name="clean_4", **ONE),
    job(name="decerr_last_output", **THREE, action="decerr_outlast"),
    job(name="clean_5", **ONE),
]


def main():
    cases.write_cases(CASES, "Write the inputs of the top-level LDPC fault test.", "build/test/top_faults")


if __name__ == "__main__":
    main()
