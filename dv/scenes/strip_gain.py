#!/usr/bin/env python3
# ============================================================================
# strip_gain.py : Y-PSNR with strip poses against the job's pose
# ============================================================================

import argparse
import os
import re
import sys

RUN_PSNR = re.compile(r"job (\d+) eye (\d): Y-PSNR (\S+) dB")


def counters(path):
    values = {}
    with open(path) as text:
        for line in text:
            fields = line.split()
            if len(fields) == 2:
                values[fields[0]] = float(fields[1])
    return values


def run_psnr(path):
    """Y-PSNR of the block's eye planes per (job, eye), from the harness log."""
    seen = {}
    with open(path) as text:
        for line in text:
            match = RUN_PSNR.search(line)
            if match:
                seen[(int(match.group(1)), int(match.group(2)))] = float(match.group(3))
    return seen


def main():
    parser = argparse.ArgumentParser(description="Fail unless strip poses bring every eye closer "
                                     "to the true view than the job's pose alone.")
    parser.add_argument("--case", required=True, help="case folder with strips, after the model run")
    parser.add_argument("--plain", required=True, help="the same case without strip keys, after the model run")
    parser.add_argument("--run", help="harness log of the case; without it the model's double path is judged")
    parser.add_argument("--name", default="strips")
    args = parser.parse_args()

    block = run_psnr(args.run) if args.run else None
    failed = False
    job = 0
    while os.path.exists(os.path.join(args.case, "m%d_counters.txt" % job)):
        strips = counters(os.path.join(args.case, "m%d_counters.txt" % job))
        plain = counters(os.path.join(args.plain, "m%d_counters.txt" % job))
        for eye in range(2):
            alone = plain["PSNR_FIXED_E%d" % eye]
            if block is None:
                seen, source = strips["PSNR_DOUBLE_E%d" % eye], "double path"
                alone = plain["PSNR_DOUBLE_E%d" % eye]
            elif (job, eye) in block:
                seen, source = block[(job, eye)], "block"
            else:
                print("%s: FAIL, the harness log has no Y-PSNR of job %d eye %d" % (args.name, job, eye))
                failed = True
                continue
            # The harness logs Y-PSNR to 0.001 dB, so both sides are compared at that precision
            closer = round(seen, 3) > round(alone, 3)
            failed |= not closer
            print("%s: job %d eye %d, Y-PSNR %.3f dB with strip poses (%s), %.3f dB with the job's "
                  "pose alone, gain %.3f dB%s" % (args.name, job, eye, seen, source, alone, seen - alone,
                                                  "" if closer else ", FAIL"))
        job += 1
    if job == 0:
        print("%s: FAIL, no model counters in %s" % (args.name, args.case))
        failed = True
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
