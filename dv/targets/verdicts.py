# Verdicts of the accuracy targets
import numpy as np


def db(value):
    return 10 * np.log10(value)


def verdict(passed):
    return "PASS" if passed else "FAIL"


def finish(failures, log):
    """Print the outcome of a check and return its exit status."""
    if failures:
        log(f"{failures} figures miss their targets")
        print("TEST FAILED", flush=True)
        return 1
    log("every figure meets its target")
    print("TEST PASSED", flush=True)
    return 0
