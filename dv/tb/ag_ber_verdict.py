"""Sums the BER jobs and applies the limit against the floating-point twin."""

import re
import sys

LIMIT = 1.5  # detector BER against the twin's, from the requirements
SETUPS = {
    "adapt": "from the reset coefficients and ideal levels, both loops adapting",
    "fixed": "MMSE coefficients and ideal levels, both loops off",
    "a": "variant A, from the reset coefficients and ideal levels, both loops adapting",
}


def main(folder, jobs, mode):
    name = "ber" if mode == "adapt" else "ber-" + mode
    print("%s: %s" % (name, SETUPS[mode]))
    bits = errors = slips = unaligned = twin_bits = twin_errors = twin_slips = 0
    for job in range(1, jobs + 1):
        path = "%s/job%d.txt" % (folder, job)
        try:
            with open(path) as handle:
                text = handle.read()
        except OSError:
            print("FAIL %s: job %d left no result" % (name, job))
            return 1
        fields = dict(re.findall(r"(\w+) (-?\d+)", text))
        if "twin_bits" not in fields:
            print("FAIL %s: job %d failed (%s)" % (name, job, text.strip()))
            return 1
        bits += int(fields["bits"])
        errors += int(fields["errors"])
        slips += int(fields["slips"])
        unaligned += int(fields["unaligned"])
        twin_bits += int(fields["twin_bits"])
        twin_errors += int(fields["twin_errors"])
        twin_slips += int(fields["twin_slips"])
    ber = errors / bits if bits else 1.0
    twin_ber = twin_errors / twin_bits if twin_bits else 1.0
    print("detector: %d errors in %d bits (BER %.3g), %d slips" % (errors, bits, ber, slips))
    print("twin: %d errors in %d bits (BER %.3g), %d slips" % (twin_errors, twin_bits, twin_ber, twin_slips))
    if bits < 1000000:
        print("FAIL %s: only %d bits counted" % (name, bits))
        return 1
    if slips or unaligned:
        print("FAIL %s: %d bit slips, %d frames unaligned" % (name, slips, unaligned))
        return 1
    if ber > LIMIT * twin_ber:
        print("FAIL %s: BER %.3g above %.1f times the twin's %.3g" % (name, ber, LIMIT, twin_ber))
        return 1
    print("PASS %s" % name)
    return 0


if __name__ == "__main__":
    sys.exit(main(sys.argv[1], int(sys.argv[2]), sys.argv[3] if len(sys.argv) > 3 else "adapt"))
