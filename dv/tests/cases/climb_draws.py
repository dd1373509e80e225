#!/usr/bin/env python3
# ============================================================================
# climb_draws.py : climber draws on the reference plant
# ============================================================================
"""Write the climb_draw_*.scn scenarios of the reference plant.

The reference plant has no leakage, no load line, a 20 W uncore and its own
voltage map, sample scales, regulator and clock timing. The named draws are
fixed, and the random draws come from fixed seeds with integer operations per
cycle (512 to 1280) and capacitances (6 to 12 nF), all compute-bound, under a
cap of 45 to 75 % of the power at the top entry.
"""

import argparse
import random
from pathlib import Path

NUM_CLUSTERS = 8
RANDOM_SEEDS = range(1, 13)

# Compute table of the reference plant, and the power unit at GAIN 0x4000
TOP_ENTRY = 25
VMAP_LOW_CODE, VMAP_LOW_V = 40, 0.73
VMAP_HIGH_CODE, VMAP_HIGH_V = 220, 1.38
SENSE_V_FULL, SENSE_I_FULL = 1.5, 400.0
GAIN = 0x4000
UNCORE_W = 20.0
UNIT_W = (SENSE_V_FULL / 4095.0) * (SENSE_I_FULL / 4095.0) * 2.0 ** 24 / GAIN

PLANT = f"""run_us              = 4000
uncore_w            = {UNCORE_W:g}
vmap_low_code       = {VMAP_LOW_CODE}
vmap_low_v          = {VMAP_LOW_V}
vmap_high_code      = {VMAP_HIGH_CODE}
vmap_high_v         = {VMAP_HIGH_V}
load_line_ohm       = 0
reg_settle_cycles   = 100
reg_settle_per_code = 20
reg_settle_jitter   = 50
clk_hop_min         = 1
clk_hop_max         = 20
clk_lock_min        = 300
clk_lock_max        = 800
act_fcode_lane      = 1
sense_v_full        = {SENSE_V_FULL}
sense_i_full        = {SENSE_I_FULL:g}
"""

COMPUTE = {"opc": [763, 966, 887, 960, 1022, 537, 564, 714],
           "ceff": [10, 10, 9, 9, 10, 12, 11, 6]}
HETERO = {"opc": [1200] * 4 + [560] * 4,
          "ceff": [10, 12, 7, 12, 8, 9, 7, 7]}
MEMORY = {"opc": [925, 1022, 817, 1002, 935, 1144, 529, 1042],
          "ceff": [12, 6, 6, 8, 10, 9, 9, 7],
          "mem": [1660, 1727, 1450, 1653, 1365, 1750, 756, 1865]}


def fcode(entry):
    return 128 + 5 * min(entry, TOP_ENTRY)


def vcode(entry):
    return 40 + 7 * min(entry, TOP_ENTRY)


def volts(code):
    step = (VMAP_HIGH_V - VMAP_LOW_V) / (VMAP_HIGH_CODE - VMAP_LOW_CODE)
    return VMAP_LOW_V + step * (code - VMAP_LOW_CODE)


def top_units(clusters):
    watts = UNCORE_W + sum(c * volts(vcode(TOP_ENTRY)) ** 2 * fcode(TOP_ENTRY) / 100.0
                           for c in clusters["ceff"])
    return watts / UNIT_W


def scenario(name, text, clusters, cap_units):
    lines = [f"# {text}", f"name                = {name}", PLANT.rstrip(),
             f"cap_units           = {int(cap_units)}",
             "cluster all kind=compute leak=0"]
    for c in range(NUM_CLUSTERS):
        fields = f"ceff={clusters['ceff'][c]} opc={clusters['opc'][c]}"
        if "mem" in clusters:
            fields += f" mem={clusters['mem'][c]}"
        lines.append(f"cluster {c} {fields}")
    return "\n".join(lines) + "\n"


def draws():
    yield "climb_draw_compute", "Compute-bound draw", COMPUTE, 7498
    yield "climb_draw_hetero", "Heterogeneous draw", HETERO, 7158
    yield "climb_draw_memory", "Memory-bound draw with no binding cap", MEMORY, 4536
    for tag, clusters in (("compute", COMPUTE), ("hetero", HETERO)):
        top = top_units(clusters)
        yield (f"climb_draw_{tag}_45", f"Draw {tag} at 45 % of the top power", clusters,
               0.45 * top)
        yield (f"climb_draw_{tag}_75", f"Draw {tag} at 75 % of the top power", clusters,
               0.75 * top)
    for seed in RANDOM_SEEDS:
        draw = random.Random(seed)
        clusters = {"opc": [draw.randint(512, 1280) for _ in range(NUM_CLUSTERS)],
                    "ceff": [draw.randint(6, 12) for _ in range(NUM_CLUSTERS)]}
        share = draw.uniform(0.45, 0.75)
        yield (f"climb_draw_random{seed:02d}", f"Random draw {seed}, cap at {100 * share:.1f} % "
               "of the top power", clusters, share * top_units(clusters))


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--cases", default=str(Path(__file__).resolve().parent))
    args = parser.parse_args()
    for name, text, clusters, cap_units in draws():
        (Path(args.cases) / f"{name}.scn").write_text(scenario(name, text, clusters, cap_units))
    return 0


if __name__ == "__main__":
    raise SystemExit(main())
