#!/usr/bin/env python3
import ctypes
import sys

try:
    import numpy as np
    from scipy import signal
except ImportError as missing:
    print(f"RESULT FAIL {missing.name} is not installed")
    sys.exit(1)

# BOUNDS
MAG_BOUND_DB = 0.1
PHASE_BOUND_DEG = 0.5
# Points more than 40 dB below the case's largest gain are not compared. For
# the comb this drops a narrow band around each null at 2*pi*j/N.
FLOOR_DB = -40.0

# GRID
# Each tone sits on a whole number of cycles in LENGTH samples, and odd bins
# give an error sequence that sums to zero over the window, so the integrator
# does not drift.
LENGTH = 1024
BINS = np.array(list(range(1, LENGTH // 2, 4)) + [LENGTH // 2 - 1])
SETTLE = 16

# OPERATING POINTS
REFERENCE = 8000  # 1/16 ADC LSB
COMP_PRESET = 60000  # fine LSB
COMP_PERIOD = 256
COMP_MIN_OFF = 3
COMP_UMAX = (COMP_PERIOD - COMP_MIN_OFF) << 9
COMP_AMPLITUDE = 40  # ADC LSB of error
COMB_LEVEL = 65536  # fine LSB
COMB_AMPLITUDE = 4096  # fine LSB

# Representative banks: Kp, Ki, Kd, post-shift
BANKS = {
    "bank N=1": (20000, 1000, 80000, 11),
    "bank N=8": (6000, 90, 30000, 9),
}


def load(path):
    lib = ctypes.CDLL(path)
    lib.wvm_comp_step.restype = ctypes.c_int
    lib.wvm_comb_step.restype = ctypes.c_int
    return lib


def tone(index, amplitude):
    k = np.arange(SETTLE + LENGTH)
    return np.round(amplitude * np.sin(2 * np.pi * index * k / LENGTH + 0.3)).astype(int)


def measured(inputs, outputs, index):
    x = np.fft.fft(inputs[SETTLE:])[index]
    y = np.fft.fft(outputs[SETTLE:])[index]
    return y / x


def compare(name, omega, fixed, ideal):
    keep = np.abs(ideal) >= np.max(np.abs(ideal)) * 10 ** (FLOOR_DB / 20)
    mag = np.abs(20 * np.log10(np.abs(fixed[keep]) / np.abs(ideal[keep])))
    phase = np.abs(np.degrees(np.angle(fixed[keep] / ideal[keep])))
    worst_mag = int(np.argmax(mag))
    worst_phase = int(np.argmax(phase))
    ok = mag[worst_mag] <= MAG_BOUND_DB and phase[worst_phase] <= PHASE_BOUND_DEG
    print(
        f"{name:10s} {int(np.sum(keep)):4d} points  "
        f"magnitude {mag[worst_mag]:.2e} dB at {omega[keep][worst_mag] / np.pi:.3f} pi  "
        f"phase {phase[worst_phase]:.2e} deg at {omega[keep][worst_phase] / np.pi:.3f} pi  "
        f"{'ok' if ok else 'FAIL'}"
    )
    return ok, int(np.sum(keep))


# COMPENSATOR
def comp_case(lib, name, kp, ki, kd, shift):
    fixed = []
    for index in BINS:
        lib.wvm_comp_reset()
        lib.wvm_comp_bank(0, kp, ki, kd, shift, -500000, 500000)
        lib.wvm_comp_limits(262143, COMP_PERIOD, COMP_MIN_OFF)
        lib.wvm_comp_preset(COMP_PRESET)
        error = tone(index, COMP_AMPLITUDE)
        ontime = np.array([lib.wvm_comp_step(REFERENCE, REFERENCE - 16 * int(e), 1, 0, 0, 0) for e in error])
        if ontime.min() <= 0 or ontime.max() >= COMP_UMAX:
            print(f"{name}: output reached a clamp at bin {index}")
            return False, 0
        fixed.append(measured(error, ontime, index))

    # C(z) = 2^-shift (Kp + Ki / (1 - z^-1) + Kd (1 - z^-1))
    omega = 2 * np.pi * BINS / LENGTH
    gain = 2.0 ** -min(shift, 16)
    numerator = gain * np.array([kp + ki + kd, -kp - 2 * kd, kd])
    _, ideal = signal.freqz(numerator, [1.0, -1.0], worN=omega)
    return compare(name, omega, np.array(fixed), ideal)


# COMB
def comb_case(lib, count):
    fixed = []
    for index in BINS:
        lib.wvm_comb_reset()
        ontime = COMB_LEVEL + tone(index, COMB_AMPLITUDE)
        command = np.array([lib.wvm_comb_step(int(u), count, 0, 0) for u in ontime])
        fixed.append(measured(ontime, command, index))

    # H(z) = (1/N) sum of z^-i, i = 0 to N-1
    omega = 2 * np.pi * BINS / LENGTH
    _, ideal = signal.freqz(np.ones(count) / count, [1.0], worN=omega)
    return compare(f"comb N={count}", omega, np.array(fixed), ideal)


def main():
    if len(sys.argv) != 2:
        print("RESULT FAIL usage: check_response.py LIBRARY")
        return 1
    lib = load(sys.argv[1])

    print(f"bounds: {MAG_BOUND_DB} dB, {PHASE_BOUND_DEG} deg, above {FLOOR_DB} dB of the peak")
    results = [comp_case(lib, name, *bank) for name, bank in BANKS.items()]
    results += [comb_case(lib, count) for count in range(1, 9)]

    failed = [r for r in results if not r[0]]
    points = sum(r[1] for r in results)
    if failed or points == 0:
        print(f"RESULT FAIL {len(failed)} of {len(results)} cases")
        return 1
    print("RESULT PASS")
    return 0


if __name__ == "__main__":
    sys.exit(main())
