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

Every draw names its compute table (vf_* keys) and its hot zones (a mask of
clusters whose zones are held hot, with their thermal floor), which the
testbench programs and the optimum obeys.
"""

import argparse
import random
from pathlib import Path

NUM_CLUSTERS = 8
RANDOM_SEEDS = range(1, 13)

# Compute tables of the reference plant, and the power unit at GAIN 0x4000
TOP_ENTRY = 25
BASE_TABLE = {"vf_fcode_base": 128, "vf_fcode_step": 5, "vf_vcode_base": 40,
              "vf_vcode_step": 7, "vf_top_entry": TOP_ENTRY}
WIDE_TABLE = {"vf_fcode_base": 60, "vf_fcode_step": 6, "vf_vcode_base": 40,
              "vf_vcode_step": 5.8, "vf_top_entry": TOP_ENTRY}
NO_HOT_ZONES = {"hot_zone_mask": 0, "therm_floor": 255}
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
COMPUTE_WIDE = {"opc": [836, 1244, 1102, 1074, 786, 1232, 637, 1138],
                "ceff": [12, 12, 7, 7, 12, 8, 7, 10]}
HETERO_WIDE = {"opc": [1200] * 4 + [560] * 4,
               "ceff": [10, 7, 8, 8, 8, 11, 7, 8]}
HETERO_HOT = {"opc": [1200] * 4 + [560] * 4,
              "ceff": [8, 6, 10, 7, 12, 12, 9, 12]}

# Zones of clusters 0, 3, 4, 5 and 7 held hot
HOT_ZONES = {"hot_zone_mask": 0b10111001, "therm_floor": 205}


def fcode(entry, table=BASE_TABLE):
    i = min(entry, table["vf_top_entry"])
    return int(table["vf_fcode_base"] + table["vf_fcode_step"] * i)


# The small offset keeps a fractional step such as 5.8 from rounding a whole
# product down
def vcode(entry, table=BASE_TABLE):
    i = min(entry, table["vf_top_entry"])
    return int(table["vf_vcode_base"] + table["vf_vcode_step"] * i + 1e-6)


def volts(code):
    step = (VMAP_HIGH_V - VMAP_LOW_V) / (VMAP_HIGH_CODE - VMAP_LOW_CODE)
    return VMAP_LOW_V + step * (code - VMAP_LOW_CODE)


def top_units(clusters):
    watts = UNCORE_W + sum(c * volts(vcode(TOP_ENTRY)) ** 2 * fcode(TOP_ENTRY) / 100.0
                           for c in clusters["ceff"])
    return watts / UNIT_W


def scenario(name, text, clusters, cap_units, table=BASE_TABLE, zones=NO_HOT_ZONES):
    lines = [f"# {text}", f"name                = {name}", PLANT.rstrip(),
             f"cap_units           = {int(cap_units)}"]
    lines += [f"{key:<19} = {value:g}" for key, value in {**table, **zones}.items()]
    lines.append("cluster all kind=compute leak=0")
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


# Draws on the wide table, from 60 to 210 in steps of 6 codes
def wide_draws():
    yield ("climb_draw_compute_wide", "Compute-bound draw on the wide table", COMPUTE_WIDE,
           7156, NO_HOT_ZONES)
    yield ("climb_draw_hetero_wide", "Heterogeneous draw on the wide table", HETERO_WIDE,
           4508, NO_HOT_ZONES)
    yield ("climb_draw_hetero_hot", "Heterogeneous draw on the wide table with hot zones",
           HETERO_HOT, 5330, HOT_ZONES)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--cases", default=str(Path(__file__).resolve().parent))
    args = parser.parse_args()
    cases = Path(args.cases)
    for name, text, clusters, cap_units in draws():
        (cases / f"{name}.scn").write_text(scenario(name, text, clusters, cap_units))
    for name, text, clusters, cap_units, zones in wide_draws():
        (cases / f"{name}.scn").write_text(scenario(name, text, clusters, cap_units,
                                                    WIDE_TABLE, zones))
    return 0


if __name__ == "__main__":
    raise SystemExit(main())
