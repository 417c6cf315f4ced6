#!/usr/bin/env python3
import pathlib
import sys

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parents[1] / "top_ldpc"))
import ldpc_top_cases as cases  # noqa: E402

job = cases.job
RV_ORDER = (0, 2, 3, 1)


def chain(tb, first_buf, **fields):
    """First transmission and retransmissions in rv order 0, 2, 3, 1, each reading the last buffer."""
    jobs = []
    for step, rv in enumerate(RV_ORDER):
        jobs.append(job(name=f"{tb}_rv{rv}", tb=tb, rv=rv, harq=1 if step == 0 else 2,
                        rd_buf=-1 if step == 0 else first_buf + step - 1, wr_buf=first_buf + step,
                        **fields))
    return jobs


SMALL = dict(bg=2, z=64, kprime=600, e=[1600], snr_db=0.0)


# Jobs run one at a time unless a job's action is "together", which announces it with the next one.
CASES = {
    "rv_chain": chain("bg1", 0, bg=1, z=104, kprime=2000, qm=2, e=[2400], snr_db=-2.0) +
                chain("bg2", 10, bg=2, z=64, kprime=600, num_cb=2, qm=4, e=[800, 804], snr_db=-2.5),
    # Write-back of a Z = 384 buffer takes 594 beats, so the abort lands inside it.
    "abort": [
        job(name="first", tb="a", harq=1, wr_buf=0, e=[25344], snr_db=-1.0),
        job(name="aborted", tb="a", rv=2, harq=2, rd_buf=0, wr_buf=1, e=[25344], snr_db=-1.0,
            action="abort_wb"),
        job(name="retransmission", tb="a", rv=2, harq=2, rd_buf=0, wr_buf=2, e=[25344], snr_db=-1.0),
    ],
    "slverr": [
        job(name="first", tb="a", harq=1, wr_buf=0, e=[25344], snr_db=-1.0),
        job(name="failed", tb="a", rv=2, harq=2, rd_buf=0, wr_buf=1, e=[25344], snr_db=-1.0,
            action="slverr_wb"),
        job(name="retransmission", tb="a", rv=2, harq=2, rd_buf=0, wr_buf=2, e=[25344], snr_db=-1.0),
    ],
    "back_to_back": [
        job(name="first", tb="a", bg=2, z=96, kprime=960, harq=1, wr_buf=0, e=[2000], snr_db=-1.0,
            action="together"),
        job(name="second", tb="a", bg=2, z=96, kprime=960, rv=2, harq=2, rd_buf=0, wr_buf=1, e=[2000],
            snr_db=-1.0, action="together"),
        job(name="third", tb="a", bg=2, z=96, kprime=960, rv=3, harq=2, rd_buf=1, wr_buf=2, e=[2000],
            snr_db=-1.0),
    ],
    "limited_ncb": chain("ncb", 0, bg=1, z=104, kprime=2000, ncb=3000, qm=2, e=[2500], snr_db=-1.0),
    "cbg": [
        job(name="first", tb="a", bg=2, z=64, kprime=600, num_cb=4, harq=1, wr_buf=0, qm=4,
            e=[800] * 4, snr_db=-3.0),
        job(name="second", tb="a", bg=2, z=64, kprime=600, num_cb=4, rv=2, harq=2, rd_buf=0, wr_buf=1,
            qm=4, e=[0, 800, 0, 800], snr_db=-3.0),
        job(name="third", tb="a", bg=2, z=64, kprime=600, num_cb=4, rv=3, harq=2, rd_buf=1, wr_buf=2,
            qm=4, e=[800, 0, 0, 800], snr_db=-3.0),
    ],
    # Channel values at the byte limits and twice the buffer per transmission
    "saturation": chain("sat", 0, bg=2, z=32, kprime=296, qm=2, e=[3200], snr_db=15.0),
    # The four-chunk sizes Z = 320 and 352 on BG1 with no filler and E = N, so that every column
    # holds values, each combined over rv 0 and 2, between Z = 384 jobs
    "wide_z": [
        job(name="z384_before", tb="a", e=[25344], snr_db=1.0),
        job(name="z320_rv0", tb="b", z=320, harq=1, wr_buf=0, e=[21120], snr_db=-1.0),
        job(name="z384_between", tb="c", e=[25344], snr_db=1.0),
        job(name="z320_rv2", tb="b", z=320, rv=2, harq=2, rd_buf=0, wr_buf=1, e=[21120], snr_db=-1.0),
        job(name="z352_rv0", tb="d", z=352, harq=1, wr_buf=2, e=[23232], snr_db=-1.0),
        job(name="z352_rv2", tb="d", z=352, rv=2, harq=2, rd_buf=2, wr_buf=3, e=[23232], snr_db=-1.0),
        job(name="z384_after", tb="e", e=[25344], snr_db=1.0),
    ],
    # A fault on each LDPC client of the DMA, then an abort behind the first output burst of a job
    # of three code blocks. Clean jobs between them show that the engine goes on.
    "faults": [
        job(name="llr_slverr", **SMALL, action="slverr_llr"),
        job(name="llr_decerr", **SMALL, action="decerr_llr"),
        job(name="clean_llr", **SMALL),
        job(name="first", tb="f", harq=1, wr_buf=0, **SMALL),
        job(name="harq_read_slverr", tb="f", rv=2, harq=2, rd_buf=0, wr_buf=1, **SMALL,
            action="slverr_harqrd"),
        job(name="harq_read_decerr", tb="f", rv=2, harq=2, rd_buf=0, wr_buf=2, **SMALL,
            action="decerr_harqrd"),
        job(name="harq_write_decerr", tb="f", rv=2, harq=2, rd_buf=0, wr_buf=3, **SMALL,
            action="decerr_harqwr"),
        job(name="retransmission", tb="f", rv=2, harq=2, rd_buf=0, wr_buf=4, **SMALL),
        job(name="output_slverr", **SMALL, action="slverr_out"),
        job(name="output_decerr", **SMALL, action="decerr_out"),
        job(name="result_slverr", **SMALL, action="slverr_result"),
        job(name="result_decerr", **SMALL, action="decerr_result"),
        job(name="clean_write", **SMALL),
        job(name="output_abort", num_cb=3, e=[25344] * 3, snr_db=1.0, action="abort_out"),
        job(name="clean_abort", **SMALL),
    ],
}


def main():
    cases.write_cases(CASES, "Write the inputs of the top-level HARQ tests.", "build/test/top_harq")


if __name__ == "__main__":
    main()
