#!/usr/bin/env python3
import pathlib
import sys

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parents[1] / "scripts"))
sys.path.insert(0, str(pathlib.Path(__file__).resolve().parents[1] / "top_ldpc"))
import ldpc_top_cases as cases  # noqa: E402
import ldpc_vectors  # noqa: E402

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

# Small-Z jobs for the abort sweep, which run on ring 0 one after another: several code blocks
# with and without HARQ, and a HARQ process sent twice. Two iterations keep each step short. The
# clean job runs on ring 1.
SMALL = dict(maxit=2, stop_syn=0, stop_crc=0, snr_db=2.0, action="abort")
CASES["abort_small_z"] = [
    job(name="bg1_z4_three", bg=1, z=4, kprime=88, num_cb=3, e=[264, 266, 262], **SMALL),
    job(name="bg2_z5_four_first", bg=2, z=5, kprime=50, num_cb=4, e=[250, 252, 248, 250],
        harq=1, wr_buf=2, **SMALL),
    job(name="bg1_z4_first", tb="p", bg=1, z=4, kprime=88, e=[264], harq=1, wr_buf=0, **SMALL),
    job(name="bg1_z4_combine", tb="p", bg=1, z=4, kprime=88, e=[200], rv=2, harq=2, rd_buf=0,
        wr_buf=1, **SMALL),
    job(name="bg2_z8_two", bg=2, z=8, kprime=80, num_cb=2, qm=4, e=[400, 404], **SMALL),
    job(name="bg1_z6_two_first", bg=1, z=6, kprime=132, num_cb=2, e=[396, 398], harq=1,
        wr_buf=3, **SMALL),
    job(name="clean", **ONE),
]

# STOPS NEAR THE START OF A CODE BLOCK
# Job A on ring 0 is stopped shortly after the first LLR read of its block 0 or 1, and job B, of
# another shape, follows on ring 1 or behind A on ring 0. Every E of an A job is a multiple of
# 32 and the test places its inputs on a beat boundary, so no beat holds LLRs of two blocks.
CASES["stop_next"] = [
    job(name="a384", z=384, num_cb=3, e=[12800, 12832, 12800], snr_db=3.0),
    job(name="a36", z=36, num_cb=3, e=[2400, 2432, 2400], snr_db=3.0),
    job(name="b128", bg=2, z=128, kprime=1200, num_cb=2, qm=4, e=[3000, 3004], snr_db=10.0),
    job(name="b176", z=176, qm=6, rv=2, e=[6000], harq=1, wr_buf=0, snr_db=10.0),
    job(name="b64", bg=2, z=64, kprime=600, num_cb=2, qm=8, e=[1600, 1608], snr_db=10.0),
]

STOP_A = ("a384", "a36")
STOP_B = ("b128", "b176", "b64")


# One line per case: A, B, ring of B, means, block of A and moment. The moment is the beat of
# the block that meets SLVERR (from 1), or the cycles from the first LLR read of the block to the
# abort write or to the end of JOB_TIMEOUT, negative for a stop before that read. Each A shape first runs unstopped beside B on each
# ring, which gives the timeout and the early aborts their reference.
def stop_sweep():
    lines = []
    for a in STOP_A:
        for ring in (1, 0):
            lines.append((a, STOP_B[ring], ring, "none", 0, 0))
    for a in STOP_A:
        for block in (0, 1):
            for beat in range(1, 9):
                lines.append((a, STOP_B[beat % 3], 1, "slverr", block, beat))
            for beat in range(1, 9, 2):
                lines.append((a, STOP_B[(beat + 1) % 3], 0, "slverr", block, beat))
            for offset in list(range(-64, 0, 4)) + list(range(0, 81, 8)):
                lines.append((a, STOP_B[offset // 4 % 3], 1, "abort", block, offset))
            for offset in range(-64, 81, 16):
                lines.append((a, STOP_B[offset // 16 % 3], 1, "timeout", block, offset))
            for offset in range(-64, 81, 32):
                lines.append((a, STOP_B[(offset // 32 + 1) % 3], 0, "timeout", block, offset))
    return lines


def main():
    args = cases.write_cases(CASES, "Write the inputs of the top-level LDPC fault test.", "build/test/top_faults")
    if "stop_next" in (args.cases or CASES):
        # The sweep runs as one test per A shape, so that each fits the run limit under Verilator
        sweep = stop_sweep()
        for name, shape in (("stops.txt", None), ("stops_a384.txt", "a384"), ("stops_a36.txt", "a36")):
            lines = [" ".join(str(field) for field in line) for line in sweep if shape in (None, line[0])]
            ldpc_vectors.write_file(pathlib.Path(args.out) / "stop_next" / name, "\n".join(lines) + "\n")
            print(f"stop_next: {len(lines)} stops in {name}")


if __name__ == "__main__":
    main()
