"""Port clocks whose every half period is drawn."""

import random

from cocotb.triggers import Timer


def period_ps(frequency_mhz: float, ppm: float = 0.0) -> float:
    """Nominal period in picoseconds of a clock at `frequency_mhz` moved by `ppm`."""
    return 1e6 / (frequency_mhz * (1.0 + ppm * 1e-6))


async def drive_clock(signal, frequency_mhz: float, phase_ps: int = 0, ppm: float = 0.0,
                      jitter: float = 0.0, rng: random.Random | None = None) -> None:
    """Drive `signal` as a clock until the task is cancelled.

    The signal is driven low at once and rises first after `phase_ps`. Every half period is
    drawn uniformly within `jitter` (a fraction, 0.02 for 2%) around the nominal half period of
    `frequency_mhz` moved by `ppm` (100 makes an 80 MHz clock 80.008 MHz). Edges are rounded to
    the picosecond with the remainder carried, so an offset of a few ppm still shows over a long
    run. The draws use `rng`, or a generator of their own seeded from the other arguments.

    Run it with cocotb.start_soon() and stop it with cancel() on the returned task. A stopped
    clock stays at its last level, and a new drive_clock() on the same signal starts it again.

        task = cocotb.start_soon(drive_clock(dut.s_clk, 80, ppm=100, jitter=0.02))
    """
    if not 0.0 <= jitter < 0.5:
        raise ValueError(f"jitter {jitter} must lie in [0, 0.5)")
    if rng is None:
        rng = random.Random(f"{frequency_mhz}/{phase_ps}/{ppm}/{jitter}")
    half = period_ps(frequency_mhz, ppm) / 2.0

    signal.value = 0
    if phase_ps > 0:
        await Timer(int(phase_ps), unit="ps")

    # Edge times kept as floats, so rounding to the picosecond never builds up
    edge = 0.0
    placed = 0
    level = 1
    while True:
        signal.value = level
        edge += half * (1.0 + rng.uniform(-jitter, jitter))
        step = max(1, round(edge) - placed)
        placed += step
        await Timer(step, unit="ps")
        level ^= 1
