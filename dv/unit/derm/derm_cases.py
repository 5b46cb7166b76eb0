#!/usr/bin/env python3
# =============================================================================
# derm_cases.py : de-rate-matcher jobs and expected values from the model
# =============================================================================

import argparse
import os
import sys

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "..", "model"))
from ptd_model import ratematch  # noqa: E402

HARQ_OFF, HARQ_STORE, HARQ_COMBINE = 0, 1, 2

ST_OK, ST_BAD_FIELD, ST_DMA_ERR = 0, 1, 4
XFER_INPUT, XFER_HARQ_RD, XFER_HARQ_WR = 1, 2, 8
RESP_SLVERR, RESP_DECERR = 2, 3
HARQ_UNCHANGED, HARQ_UPDATED, HARQ_UNDEFINED = 0, 1, 2

ERR_NONE, ERR_INPUT, ERR_HARQ_RD, ERR_HARQ_WR, ERR_HARQ_RD_SECOND = 0, 1, 2, 3, 4


# =============================================================================
# Job building
# =============================================================================

class Builder:
    def __init__(self, seed, region):
        self.rng = np.random.RandomState(seed)
        self.region = region
        self.jobs = []
        self.harq_buffers = {}

    def address(self, slot, align):
        base = 0x5A_0000_0000 + (self.region << 28) + (slot << 17)
        return base + (int(self.rng.randint(0, 64)) if align is None else align)

    def llrs(self, e, style="uniform"):
        if style == "gauss":
            values = np.round(self.rng.normal(0.0, 40.0, e))
        elif style == "extreme":
            values = self.rng.choice([-128, -127, 127, -1, 1, 0, 64, -64], e)
        else:
            values = self.rng.randint(-128, 128, e)
        return np.clip(values, -128, 127).astype(np.int64)

    def add(self, name, k, m, memory, k0, e, mask, period, shift, harq, *, style="uniform",
            old_style="uniform", chain=None, err=ERR_NONE, err_beat=0, err_resp=RESP_SLVERR,
            status=ST_OK, perf=0, hold=0, in_align=None, harq_align=None):
        ncb = ratematch.ncb_of(k, memory)
        assert k % 8 == 0 and 40 <= k <= 6144 and (k // m) % 2 == 0
        assert 20 * k <= 19 * e <= 95 * k and k0 < ncb
        assert 1 <= period <= 32 and (mask & ((1 << period) - 1)) != 0
        slot = len(self.jobs)
        llrs = self.llrs(e, style)
        in_addr = self.address(2 * slot, in_align)

        # old HARQ contents: fresh, or whatever an earlier job left there
        if chain is not None:
            harq_addr, old = self.harq_buffers[chain]
            harq_init = 0
        else:
            harq_addr = self.address(2 * slot + 1, harq_align)
            if old_style == "extreme":
                old = self.rng.choice([-128, -127, 127, 126, -126, 0], ncb).astype(np.int64)
            else:
                old = self.rng.randint(-128, 128, ncb).astype(np.int64)
            harq_init = 1

        expect = ratematch.derate(llrs, k, memory, k0, mask, period, shift, harq, old)
        exp_status, exp_err, exp_state = status, 0, HARQ_UNCHANGED
        if status == ST_OK and err != ERR_NONE:
            exp_status = ST_DMA_ERR
            code = {ERR_INPUT: XFER_INPUT, ERR_HARQ_RD: XFER_HARQ_RD,
                    ERR_HARQ_RD_SECOND: XFER_HARQ_RD, ERR_HARQ_WR: XFER_HARQ_WR}[err]
            exp_err = (err_resp << 4) | code
            exp_state = HARQ_UNDEFINED if err == ERR_HARQ_WR else HARQ_UNCHANGED
        elif status == ST_OK and harq != HARQ_OFF:
            exp_state = HARQ_UPDATED
        elif status != ST_OK:
            exp_err = 9

        # the buffer as a later job will find it
        if harq != HARQ_OFF and status == ST_OK:
            if err == ERR_NONE:
                self.harq_buffers[name] = (harq_addr, expect)
            elif err != ERR_HARQ_WR:
                self.harq_buffers[name] = (harq_addr, old)

        self.jobs.append(dict(
            name=name, k=k, m=m, memory=memory, k0=k0, e=e, mask=mask, period=period,
            shift=shift, harq=harq, status=status, in_addr=in_addr, harq_addr=harq_addr,
            harq_init=harq_init, err=err, err_beat=err_beat, err_resp=err_resp,
            exp_status=exp_status, exp_err=exp_err, exp_state=exp_state, perf=perf, hold=hold,
            llrs=llrs, old=old, expect=expect))

    def write(self, path):
        with open(path, "w") as out:
            out.write("jobs %d\n" % len(self.jobs))
            for j in self.jobs:
                out.write("job %s %d %d %d %d %d %d %d %d %d %d %d %x %x %d %d %d %d %d %d %d %d %d\n" % (
                    j["name"], j["k"], j["m"], j["memory"], j["k0"], j["e"], j["mask"],
                    j["period"], j["shift"], j["harq"], j["status"], j["harq_init"],
                    j["in_addr"], j["harq_addr"], j["err"], j["err_beat"], j["err_resp"],
                    j["exp_status"], j["exp_err"], j["exp_state"], j["perf"], j["hold"],
                    ratematch.ncb_of(j["k"], j["memory"])))
                for label, values in (("llr", j["llrs"]), ("old", j["old"]), ("exp", j["expect"])):
                    out.write(label)
                    for index, value in enumerate(values):
                        out.write("%s%02x" % ("\n" if index % 32 == 0 else " ", int(value) & 0xFF))
                    out.write("\n")


def min_e(k):
    return -(-20 * k // 19)


def auto_windows(k):
    return 8 if k % 16 == 0 else 4


# =============================================================================
# Job lists
# =============================================================================

def directed(path):
    b = Builder(1101, 1)
    b.add("k40_rate13", 40, 1, 3, 0, 132, 0x1, 1, 0, HARQ_OFF)
    b.add("k40_m4_punct", 40, 4, 3, 17, 120, 0x3, 3, 1, HARQ_OFF, hold=200)
    b.add("k6144_rate13", 6144, 8, 3, 0, 18444, 0x1, 1, 0, HARQ_OFF, style="gauss")
    b.add("high_rate", 2048, 8, 3, 0, min_e(2048), 0x1, 32, 0, HARQ_OFF)
    b.add("high_rate_k0_par", 2048, 8, 3, 3000, min_e(2048), 0x80000001, 32, -1, HARQ_OFF)
    b.add("k0_near_ncb", 512, 2, 2, 3 * 512 + 8 - 2, 3 * 512, 0xB, 4, -2, HARQ_OFF)
    b.add("k0_tail_sys", 256, 4, 3, 256 + 3, 600, 0x5, 3, 2, HARQ_OFF)
    b.add("k0_upper_chunk", 1024, 4, 3, 1024 + 6 + 2 * (256 + 96) + 40, 2000, 0x7, 4, 0,
          HARQ_COMBINE)
    b.add("repetition_wrap", 256, 2, 2, 100, 5 * 256, 0x1, 32, 1, HARQ_OFF)
    b.add("repetition_combine", 104, 4, 3, 50, 5 * 104, 0x2, 2, 2, HARQ_COMBINE,
          old_style="extreme")
    b.add("harq_store", 1000, 4, 3, 300, 2400, 0x6, 3, -1, HARQ_STORE)
    b.add("harq_combine", 1000, 4, 3, 1700, 2700, 0x5, 3, 0, HARQ_COMBINE, chain="harq_store")
    b.add("harq_combine_again", 1000, 4, 3, 0, 1100, 0x1, 1, 3, HARQ_COMBINE, chain="harq_combine",
          style="extreme")
    for shift in range(-3, 4):
        k = 64 + 8 * (shift + 3)
        harq = HARQ_COMBINE if shift % 2 else HARQ_OFF
        b.add("shift_%+d" % shift, k, auto_windows(k), 3 if shift >= 0 else 2, 11 * (shift + 3),
              3 * k, 0x3, 2, shift, harq, style="extreme", old_style="extreme")
    b.add("saturation", 48, 8, 3, 5, 5 * 48, 0xF, 4, 3, HARQ_COMBINE, style="extreme",
          old_style="extreme")
    b.add("k6136_m4", 6136, 4, 3, 0, 3 * 6136 + 12, 0x3, 2, 0, HARQ_OFF)
    b.add("k3080_auto", 3080, 4, 3, 9000, 8000, 0x1F, 5, 1, HARQ_COMBINE, hold=400)
    b.add("k48_m8", 48, 8, 2, 40, 200, 0x1, 2, 0, HARQ_STORE)
    b.add("bad_field_token", 64, 4, 3, 0, 192, 0x1, 1, 0, HARQ_COMBINE, status=ST_BAD_FIELD)
    b.add("k6144_m1_store", 6144, 1, 2, 12345, 20000, 0x2D, 6, 0, HARQ_STORE)
    b.add("k6144_m8_combine", 6144, 8, 3, 7001, 15000, 0x3, 3, -1, HARQ_COMBINE)
    b.write(path)


def random_jobs(path, count):
    b = Builder(2202, 2)
    rng = b.rng
    for index in range(count):
        if rng.randint(0, 8) == 0:
            k = 8 * int(rng.randint(5, 769))
        else:
            k = 8 * int(rng.randint(5, 257))
        windows = [m for m in (1, 2, 4, 8) if (k // m) % 2 == 0 and k % m == 0]
        m = int(rng.choice(windows))
        memory = int(rng.choice([2, 3]))
        ncb = ratematch.ncb_of(k, memory)
        period = int(rng.randint(1, 33))
        mask = int(rng.randint(1, 1 << period)) if period < 32 else int(rng.randint(1, 1 << 31))
        # bits at and above the period must be ignored
        mask = (mask | (int(rng.randint(0, 1 << 31)) << period)) & 0xFFFFFFFF
        e = int(rng.randint(min_e(k), 5 * k + 1))
        k0 = int(rng.randint(0, ncb))
        shift = int(rng.randint(-3, 4))
        harq = int(rng.randint(0, 3))
        chain = None
        if harq == HARQ_COMBINE and b.harq_buffers and rng.randint(0, 2):
            # combine onto the buffer of the last HARQ job that had this geometry
            for name, (_, buffer) in reversed(list(b.harq_buffers.items())):
                if len(buffer) == ncb:
                    chain = name
                    break
        style = ["uniform", "gauss", "extreme"][int(rng.randint(0, 3))]
        b.add("random_%02d" % index, k, m, memory, k0, e, mask, period, shift, harq,
              style=style, chain=chain, hold=int(rng.choice([0, 0, 50, 300])))
    b.write(path)


def error_jobs(path):
    b = Builder(3303, 3)
    b.add("input_err_combine", 512, 4, 3, 70, 1500, 0x3, 2, 0, HARQ_COMBINE,
          err=ERR_INPUT, err_beat=3)
    b.add("after_input_err", 512, 4, 3, 70, 1500, 0x3, 2, 0, HARQ_COMBINE,
          chain="input_err_combine")
    b.add("input_err_first_beat", 256, 2, 2, 0, 700, 0x1, 1, 1, HARQ_OFF,
          err=ERR_INPUT, err_beat=0, err_resp=RESP_DECERR)
    b.add("input_err_last_beat", 256, 2, 2, 5, 700, 0x1, 1, 1, HARQ_STORE,
          err=ERR_INPUT, err_beat=21)
    b.add("harq_rd_err_first", 1024, 8, 3, 500, 2000, 0x5, 3, 0, HARQ_COMBINE,
          err=ERR_HARQ_RD, err_beat=2)
    b.add("harq_rd_err_second", 1024, 8, 3, 2500, 2000, 0x5, 3, 0, HARQ_COMBINE,
          err=ERR_HARQ_RD_SECOND, err_beat=1, err_resp=RESP_DECERR)
    b.add("long_before_wb_err", 4096, 8, 3, 0, 3 * 4096 + 12, 0x1, 1, 0, HARQ_OFF, hold=2000)
    b.add("harq_wr_err_short", 40, 1, 3, 0, 132, 0x1, 1, 0, HARQ_COMBINE,
          err=ERR_HARQ_WR, err_resp=RESP_DECERR)
    b.add("after_wr_err", 40, 1, 3, 10, 100, 0x1, 1, 0, HARQ_STORE)
    b.add("after_errors_combine", 512, 4, 3, 900, 1400, 0x9, 4, -1, HARQ_COMBINE)
    b.add("harq_wr_err_early", 1024, 8, 3, 300, 3100, 0x5, 3, 0, HARQ_COMBINE,
          err=ERR_HARQ_WR)
    b.add("after_wr_err_early", 512, 4, 3, 0, 1400, 0x1, 1, 0, HARQ_STORE)
    b.write(path)


def no_harq_jobs(path):
    b = Builder(5505, 5)
    b.add("k40_rate13", 40, 1, 3, 0, 132, 0x1, 1, 0, HARQ_OFF)
    b.add("k0_near_ncb", 512, 2, 2, 3 * 512 + 8 - 2, 3 * 512, 0xB, 4, -2, HARQ_OFF, hold=300)
    b.add("repetition_wrap", 256, 2, 2, 100, 5 * 256, 0x1, 32, 1, HARQ_OFF)
    b.add("k3080_auto", 3080, 4, 3, 9000, 8000, 0x1F, 5, -3, HARQ_OFF)
    b.add("input_err", 256, 2, 2, 0, 700, 0x1, 1, 1, HARQ_OFF, err=ERR_INPUT, err_beat=4)
    b.add("bad_field_token", 64, 4, 3, 0, 192, 0x1, 1, 0, HARQ_OFF, status=ST_BAD_FIELD)
    b.add("k6144_m2", 6144, 2, 3, 11111, 25000, 0x35, 6, 2, HARQ_OFF, style="extreme")
    b.write(path)


def perf_jobs(path):
    b = Builder(4404, 4)
    b.add("perf_k6144_rate13", 6144, 8, 3, 0, 3 * 6144 + 12, 0x1, 1, 0, HARQ_OFF,
          style="gauss", perf=600, in_align=0)
    b.add("perf_k6144_m1", 6144, 1, 3, 0, 3 * 6144 + 12, 0x1, 1, 0, HARQ_OFF,
          style="gauss", perf=600, in_align=7)
    b.write(path)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", required=True)
    args = parser.parse_args()
    os.makedirs(args.out, exist_ok=True)
    directed(os.path.join(args.out, "directed.txt"))
    random_jobs(os.path.join(args.out, "random.txt"), 40)
    error_jobs(os.path.join(args.out, "errors.txt"))
    perf_jobs(os.path.join(args.out, "perf.txt"))
    no_harq_jobs(os.path.join(args.out, "no_harq.txt"))


if __name__ == "__main__":
    main()
