#!/usr/bin/env python3
# Random harness sweep

import argparse
import random
import subprocess
import sys
import time

RATES = ["1/2", "1/3", "1/4", "1/6"]

# Eb/N0 in dB where decoding is hopeless, marginal and clean, per rate
SNR = {
    "1/2": (-0.5, 1.3, 4.0),
    "1/3": (-1.0, 0.8, 3.5),
    "1/4": (-1.2, 0.6, 3.5),
    "1/6": (-1.5, 0.4, 3.0),
}

CRC = {
    16: ["crc = 16", "crc_poly = 0x1021", "crc_init = 0xffff"],
    32: ["crc = 32", "crc_poly = 0x04c11db7", "crc_init = 0xffffffff"],
}

# Symbol-iterations one run may cost, so that a run takes a minute or two
BUDGET = {"large": 4.0e5, "small": 3.0e5}

BUILDS = ["large", "small", "large-r4", "small-r4"]


def base_build(build):
    return build[:-3] if build.endswith("-r4") else build


# A radix-4 build takes its own draws from a second stream, so that every
# other draw of a seed matches the radix-2 build of the same size.
def radix4_draws(build, seed, salt):
    if not build.endswith("-r4"):
        return None
    return random.Random(seed * salt + 104729 + (1 if base_build(build) == "small" else 0))


def radix4_n(extra, n):
    # Take an odd N in a third of the runs, so that the last pair of a half holds one step
    if extra and extra.random() < 0.33:
        return extra.randrange(257, 8920, 2)
    return n


def radix4_code(extra, n, change_n=None):
    if not extra:
        return []
    args = []

    # Take an odd acquisition length in four runs of ten
    if extra.random() < 0.4:
        args += ["--set", "acq_len = %d" % extra.choice([1, 3, 33, 63, 79, 127])]

    # Pick the table, the stride table only where every profile of the run allows it
    table = extra.choice(["default", "random", "stride"])
    if table == "stride" and (n % 8 or (change_n and change_n % 8)):
        table = "random"
    if table == "random":
        args += ["--set", "perm = random", "--set", "perm_seed = %d" % extra.randint(1, 65535)]
    elif table == "stride":
        args += ["--set", "perm = stride"]
    return args


def draw(build, seed, scale=1.0, force_n=None, max_frames=60):
    rng = random.Random(seed * 7919 + (1 if base_build(build) == "small" else 0))
    extra = radix4_draws(build, seed, 7919)
    args = ["--seed", str(seed)]

    # Pick the code, drawing N even when it is forced so that the other draws stay the same
    n = rng.choice([256, 256, 1784, 1784, 3568, 8920, 8920, rng.randint(256, 8920)])
    n = radix4_n(extra, n)
    if force_n:
        n = force_n
    rate = rng.choice(RATES)
    stop = rng.choice(["fixed", "s2", "crc", "combined"])
    crc = rng.choice([0, 16, 32])
    if stop in ("crc", "combined") and crc == 0:
        crc = rng.choice([16, 32])
    iters = rng.choice([1, 2, 4, 8, 8, 10, 16, 32])
    if n > 4000:
        iters = min(iters, 10)
    args += ["--n", str(n), "--rate", rate, "--iters", str(iters), "--stop", stop]
    for line in CRC.get(crc, []):
        args += ["--set", line]
    if stop in ("s2", "combined"):
        args += ["--set", "theta = %d" % rng.choice([0, 8, 24, 64, 200])]
    marker = rng.choice([16, 32, 64, 64, 96, 128, 192])
    args += ["--marker-len", str(marker)]
    args += ["--set", "acq_len = %d" % rng.choice([0, 32, 64, 80, 128])]
    args += ["--set", "kappa = %d" % rng.choice([16, 32, 40, 63])]
    if rng.random() < 0.2:
        args += ["--set", "gain_avg = %d" % rng.randint(0, 7)]

    # Pick the channel, hopeless to clean
    low, mid, high = SNR[rate]
    regime = rng.choice(["hopeless", "marginal", "clean", "clean"])
    ebn0 = {"hopeless": rng.uniform(low - 1.0, low), "marginal": rng.uniform(low, high),
            "clean": rng.uniform(high, high + 4.0)}[regime]
    if marker < 64 and regime == "hopeless":
        marker_args = ["--marker-len", "96"]
        args += marker_args
        marker = 96
    args += ["--ebn0", "%.2f" % ebn0]

    # Size the run to its budget
    cost = n * iters * (3 if rate == "1/6" else 2)
    frames = int(max(3, min(max_frames, scale * BUDGET[base_build(build)] / cost)))
    scenario = rng.choice(["plain", "backpressure", "longstall", "stall", "line", "gaps", "slips", "flip",
                           "invert", "erase", "reset", "change", "flush", "idleflush", "flushresume",
                           "early"])
    if rng.random() < 0.5:
        args += ["--poll", str(rng.choice([7, 50, 300]))]
    drops = False
    change_n = None
    if scenario == "backpressure":
        args += ["--egress", rng.choice(["random", "bursty"])]
    elif scenario == "longstall":
        args += ["--egress", "long", "--stall-max", str(rng.choice([2000, 30000, 200000]))]
    elif scenario == "stall":
        args += ["--egress", "stall", "--ingress", rng.choice(["auto", "line"])]
        drops = True
    elif scenario == "line":
        args += ["--ingress", "line", "--egress", rng.choice(["ready", "random", "bursty"])]
        drops = True
    elif scenario == "gaps":
        args += ["--ingress", "gaps", "--duty", "%.2f" % rng.uniform(0.02, 0.5)]
    elif scenario == "slips":
        for frame in sorted(rng.sample(range(2, frames + 2), min(3, frames))):
            args += ["--slip", "%d:%d" % (frame, rng.choice([-3, -2, -1, 1, 2, 3]))]
    elif scenario == "flip":
        args += ["--flip", str(rng.randint(2, frames + 1))]
    elif scenario == "invert":
        args += ["--invert"]
    elif scenario == "erase":
        args += ["--erase", str(rng.randint(1, frames)), "--miss-limit", str(rng.randint(1, 4))]
    elif scenario == "reset":
        frames = max(frames, 4)
        args += ["--reset-at", str(rng.randint(1, frames - 2)), "--egress", rng.choice(["ready", "random"])]
        if rng.random() < 0.5:
            args += ["--check", "resetbeat"]
    elif scenario == "change":
        change_n = rng.choice([256, 1784, rng.randint(256, 8920)])
        args += ["--change-n", str(change_n),
                 "--change-rate", rng.choice(RATES), "--change-frames", str(rng.randint(2, 6))]
        frames = min(frames, 6)
    elif scenario in ("flush", "idleflush"):
        frames = max(2, min(frames, 8))
        args += ["--end", rng.choice(["marker", "before", "codeword"])]
        if scenario == "flush":
            args += ["--flush", "control"]
            if rng.random() < 0.3:
                args += ["--quiesce-first"]
        else:
            args += ["--flush", "idle", "--flush-idle", str(rng.choice([1, 50, 1000, 30000]))]
        if rng.random() < 0.5:
            change_n = rng.choice([256, 1784])
            args += ["--change-n", str(change_n), "--change-rate", rng.choice(RATES),
                     "--change-frames", str(rng.randint(2, 4))]
    elif scenario == "flushresume":
        frames = max(2, min(frames, 8))
        args += ["--end", "resume", "--flush", "control"]
    elif scenario == "early":
        args += ["--early-access"]
    if drops:
        args += ["--allow-drops"]
    args += ["--frames", str(frames)]

    # Add the radix-4 draws last, where a later --set wins
    args += radix4_code(extra, n, change_n)
    return scenario, regime, args


def draw_resets(build, seed):
    rng = random.Random(seed * 6007 + (1 if base_build(build) == "small" else 0))
    extra = radix4_draws(build, seed, 6007)
    args = ["--seed", str(seed)]

    # Pick a short code, so that every restart releases frames soon
    n = rng.choice([256, 256, 512, 1000, 1784, rng.randint(256, 3568)])
    if extra and extra.random() < 0.33:
        n = extra.randrange(257, 3568, 2)
    rate = rng.choice(RATES)
    stop = rng.choice(["fixed", "s2", "crc", "combined"])
    crc = rng.choice([16, 32]) if stop in ("crc", "combined") else rng.choice([0, 16])
    args += ["--n", str(n), "--rate", rate, "--iters", str(rng.choice([1, 2, 4, 8])), "--stop", stop]
    for line in CRC.get(crc, []):
        args += ["--set", line]
    if stop in ("s2", "combined"):
        args += ["--set", "theta = %d" % rng.choice([0, 24, 200])]
    args += ["--marker-len", str(rng.choice([32, 64, 96, 192]))]
    low, mid, high = SNR[rate]
    args += ["--ebn0", "%.2f" % rng.uniform(mid, high + 3.0)]

    # Pick the traffic and the number of resets
    args += ["--egress", rng.choice(["ready", "random", "bursty"])]
    if rng.random() < 0.3:
        args += ["--ingress", "gaps", "--duty", "%.2f" % rng.uniform(0.05, 0.5)]
    if rng.random() < 0.5:
        args += ["--poll", str(rng.choice([7, 50, 300]))]
    resets = rng.randint(6, 16)
    args += ["--resets", str(resets), "--frames", str(rng.randint(2, 4))]
    args += radix4_code(extra, n)
    return "resets", "%d resets" % resets, args


# Table errors come from a third stream and only when asked for, so that the
# command line of every seed stays the same without them.
def table_error(build, seed, n):
    rng = random.Random(seed * 15485863 + (1 if base_build(build) == "small" else 0))
    if rng.random() >= 0.2:
        return []
    return ["--inject", "%d:%d" % (rng.randrange(0, (n + 7) // 8), rng.choice([1, 2, 3]))]


def main():
    parser = argparse.ArgumentParser(description="random harness sweep on fixed seeds")
    parser.add_argument("--binary", required=True)
    parser.add_argument("--build", required=True, choices=BUILDS)
    parser.add_argument("--first", type=int, default=1)
    parser.add_argument("--runs", type=int, default=10)
    parser.add_argument("--log", default=None)
    parser.add_argument("--timeout", type=int, default=1800)
    parser.add_argument("--coverage", default="/dev/null", help="coverage data file of every run")
    parser.add_argument("--scale", type=float, default=1.0, help="factor on the frames of every run")
    parser.add_argument("--n", type=int, default=0, help="N of every run, 0 to draw it")
    parser.add_argument("--max-frames", type=int, default=60, help="most frames of a run")
    parser.add_argument("--resets", action="store_true", help="draw runs with resets at random points")
    parser.add_argument("--errors", action="store_true", help="draw a permutation table error in one run of five")
    options = parser.parse_args()

    failures = 0
    log = open(options.log, "a") if options.log else None
    for seed in range(options.first, options.first + options.runs):
        if options.resets:
            scenario, regime, args = draw_resets(options.build, seed)
        else:
            scenario, regime, args = draw(options.build, seed, options.scale, options.n, options.max_frames)
        if options.errors:
            args += table_error(options.build, seed, int(args[args.index("--n") + 1]))
        command = [options.binary, "--build", options.build] + args
        run = command + ["+verilator+coverage+file+" + options.coverage]
        start = time.time()
        try:
            result = subprocess.run(run, stdout=subprocess.PIPE, stderr=subprocess.STDOUT, text=True,
                                    timeout=options.timeout)
            output, status = result.stdout, result.returncode
        except subprocess.TimeoutExpired as expired:
            output, status = (expired.stdout or b"").decode() if isinstance(expired.stdout, bytes) else \
                (expired.stdout or ""), -1
        summary = [line for line in output.splitlines() if line.startswith(("PASS", "FAIL"))]
        verdict = summary[-1] if summary else "FAIL no summary line, exit status %d" % status
        if status != 0:
            failures += 1
        egress = [text for text in output.splitlines() if text.startswith("egress:")]
        line = "%s %s seed %d %s %s %.0fs: %s\n  %s%s" % (
            "ok  " if status == 0 else "FAIL", options.build, seed, scenario, regime, time.time() - start, verdict,
            " ".join(command[1:]), "".join("\n  " + text for text in egress))
        print(line, flush=True)
        if log:
            log.write(line + "\n")
            if status != 0:
                errors = [text for text in output.splitlines() if text.startswith("ERROR")][:6]
                log.write("".join("    " + text + "\n" for text in errors))
            log.flush()
    print("sweep %s: %d runs, %d failed" % (options.build, options.runs, failures))
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
