#!/usr/bin/env python3
# ============================================================================
# climb_optimum.py : constrained throughput optimum of the climb scenarios
# ============================================================================
"""Write climb_optimum.tsv, the best summed throughput under each steady cap.

The plant's steady state is solved from the same equations and constants as
the SystemVerilog plant. Every V/F entry fixes the rail setpoint, and SLSQP
then finds the cluster frequencies below that entry's fcode that maximize
summed throughput at or under the cap. The best entry wins. The Lagrange
multiplier of the cap, in ops/ns per W, is the marginal throughput per watt of
the clusters that sit between their bounds at the optimum.

The cap is the lowest of the window limits a scenario sets (cap_w, mid_w,
slow_w). A scenario may also set a compute current limit (ilimit_a), met by
the rail current under load, and a fixed ceiling on one cluster
(ceiling_cluster, ceiling_fcode).

Scenarios of the reference plant (climb_draw_*.scn, cap in cap_units) go to
climb_draw_optimum.tsv instead. Their optimum is found exactly: at each usable
entry of the draw table every cluster takes an integer code from F_LO up to
the entry's fcode, with the rail at the entry's voltage, and the best sum
of throughput with 20 W + sum of C*V^2*f at most 99.5 % of the cap wins. The
compute table is the one the scenario names (vf_* keys), and a cluster whose
zone is held hot (hot_zone_mask) takes no code above therm_floor.
"""

import argparse
import sys
from pathlib import Path

import numpy as np
from scipy.optimize import minimize

NUM_CLUSTERS = 8

# Plant constants
VCODE_BASE_V = 0.40
VCODE_STEP_V = 0.004
FCODE_STEP_GHZ = 0.010
LOAD_LINE_OHM = 0.0002
RTH_C_PER_W = 1.2
V_FLOOR = 0.1
MEMORY_KNEE_GHZ = 1.2

# Testbench V/F table and arbiter settings of the climb tests
VF_ENTRIES = 32
VF_VCODE_BASE = 40
VF_VCODE_STEP = 6
VF_FCODE_BASE = 64
VF_FCODE_STEP = 6
LL_GUARD_C = 20
SAFE_FCODE = 64

CLUSTER_DEFAULT = {"ceff": 10.0, "opc": 1024.0, "mem": 1.0e6, "leak": 1.0, "kv": 3.0,
                   "kt": 0.02}
GLOBAL_DEFAULT = {"uncore_w": 5.0, "compute_base_w": 0.0, "ambient_c": 45.0}

# Limits a scenario may leave out, with the testbench's values for none
NO_WINDOW_LIMIT_W = 5000.0
NO_CURRENT_LIMIT_A = 409.5
NO_CEILING_CLUSTER = -1
NO_CEILING_FCODE = 255
FIELDS = ("ceff", "opc", "mem", "leak", "kv", "kt")


# ----------------------------------------------------------------------------
# Scenario reader, with the plant's rules
# ----------------------------------------------------------------------------
def split_line(line):
    line = line.split("#", 1)[0]
    for ch in "=,\t\r\n":
        line = line.replace(ch, " ")
    return line.split()


def read_scenario(path):
    clusters = [dict(CLUSTER_DEFAULT) for _ in range(NUM_CLUSTERS)]
    values = dict(GLOBAL_DEFAULT)
    name = path.stem
    phases = 0
    for number, raw in enumerate(path.read_text().splitlines(), 1):
        words = split_line(raw)
        if not words:
            continue
        first, rest = words[0], words[1:]
        if first in ("cluster", "phase"):
            if first == "phase":
                phases += 1
                continue
            targets = range(NUM_CLUSTERS) if rest[0] == "all" else [int(rest[0])]
            pairs = rest[1:]
            for c in targets:
                for key, text in zip(pairs[0::2], pairs[1::2]):
                    if key == "kind":
                        if text == "compute":
                            clusters[c]["mem"] = 1.0e6
                        elif text == "memory":
                            clusters[c]["mem"] = MEMORY_KNEE_GHZ * clusters[c]["opc"]
                    elif key in FIELDS:
                        clusters[c][key] = float(text)
                    else:
                        sys.exit(f"{path}:{number}: unknown field {key}")
        elif first == "name" and len(rest) == 1:
            name = rest[0]
        elif len(rest) == 1:
            values[first] = float(rest[0])
        else:
            sys.exit(f"{path}:{number}: cannot read '{first}'")
    return name, clusters, values, phases


# ----------------------------------------------------------------------------
# Plant steady state
# ----------------------------------------------------------------------------
def vcode_volts(code):
    return VCODE_BASE_V + VCODE_STEP_V * code


def vf_entry(i):
    return VF_VCODE_BASE + VF_VCODE_STEP * i, VF_FCODE_BASE + VF_FCODE_STEP * i


class Plant:
    """Steady state of the eight clusters on the shared rail."""

    def __init__(self, clusters, values):
        self.values = values
        for key in FIELDS:
            setattr(self, key, np.array([cl[key] for cl in clusters]))

    def power(self, volts, ghz, temps):
        v = max(volts, V_FLOOR)
        leakage = (self.leak * v * np.exp(self.kv * (v - 0.7))
                   * np.exp(self.kt * (temps - 60.0)))
        return self.ceff * v * v * ghz + leakage

    # A fixed number of passes keeps the result smooth in the frequencies,
    # which the optimizer's finite differences need
    def operating_point(self, ghz, v_set):
        ghz = np.asarray(ghz, dtype=float)
        volts = v_set
        temps = np.full(NUM_CLUSTERS, self.values["ambient_c"])
        for _ in range(40):
            powers = self.power(volts, ghz, temps)
            rail = powers.sum() + self.values["compute_base_w"]
            volts = v_set - LOAD_LINE_OHM * rail / max(volts, V_FLOOR)
            temps = self.values["ambient_c"] + RTH_C_PER_W * powers
        powers = self.power(volts, ghz, temps)
        return volts, powers, powers.sum() + self.values["compute_base_w"]

    def total_power(self, ghz, v_set):
        return self.operating_point(ghz, v_set)[2] + self.values["uncore_w"]

    def rail_current(self, ghz, v_set):
        volts, _, rail = self.operating_point(ghz, v_set)
        return rail / max(volts, V_FLOOR)

    def throughput(self, ghz):
        return float(np.minimum(np.asarray(ghz) * self.opc, self.mem).sum())


# ----------------------------------------------------------------------------
# Optimum
# ----------------------------------------------------------------------------
# A cluster gains nothing above its memory knee, so its frequency is bounded
# there and the objective becomes linear in the frequencies
def optimize_entry(plant, limits, entry):
    cap_w, current_a, ceiling_ghz = limits
    vcode, fcode = vf_entry(entry)
    v_set = vcode_volts(vcode + LL_GUARD_C)
    low = SAFE_FCODE * FCODE_STEP_GHZ
    high = fcode * FCODE_STEP_GHZ

    def fits(x):
        return (plant.total_power(x, v_set) <= cap_w
                and plant.rail_current(x, v_set) <= current_a)

    if high < low or not fits(np.full(NUM_CLUSTERS, low)):
        return None
    upper = np.clip(np.minimum(plant.mem / plant.opc, ceiling_ghz), low, high)
    bounds = list(zip([low] * NUM_CLUSTERS, upper))

    constraints = [{"type": "ineq", "fun": lambda x: cap_w - plant.total_power(x, v_set)}]
    if current_a < NO_CURRENT_LIMIT_A:
        constraints.append({"type": "ineq",
                            "fun": lambda x: current_a - plant.rail_current(x, v_set)})
    result = minimize(lambda x: -float(x @ plant.opc) / 1000.0, 0.5 * (low + upper),
                      method="SLSQP", bounds=bounds, constraints=constraints,
                      options={"maxiter": 300, "ftol": 1e-12})
    ghz = np.clip(result.x, low, upper)
    # Step back until every limit holds, so that a slightly infeasible end
    # point never counts
    for _ in range(400):
        if fits(ghz):
            break
        ghz = np.maximum(low, ghz - 0.0001)
    if not fits(ghz):
        return None
    volts, _, rail = plant.operating_point(ghz, v_set)
    return (plant.throughput(ghz), list(ghz), rail + plant.values["uncore_w"], volts,
            multiplier(plant, ghz, v_set, low, upper), rail / max(volts, V_FLOOR))


# Marginal throughput per watt of the free clusters. When every cluster sits
# on a bound, the compute-bound ones at the entry's top give the bound.
def multiplier(plant, ghz, v_set, low, upper, step=0.001):
    base = plant.total_power(ghz, v_set)
    ratios = []
    free = [c for c in range(NUM_CLUSTERS) if low + step < ghz[c] < upper[c] - step]
    if not free:
        free = [c for c in range(NUM_CLUSTERS) if plant.mem[c] > ghz[c] * plant.opc[c] * 1.001]
    for c in free:
        moved = np.array(ghz)
        moved[c] -= step
        watts = (base - plant.total_power(moved, v_set)) / step
        ratios.append(plant.opc[c] / watts)
    return float(np.median(ratios)) if ratios else 0.0


def scenario_limits(values):
    cap_w = min(values["cap_w"], values["mid_w"], values["slow_w"])
    ceiling = np.full(NUM_CLUSTERS, np.inf)
    if values["ceiling_cluster"] >= 0:
        ceiling[int(values["ceiling_cluster"])] = values["ceiling_fcode"] * FCODE_STEP_GHZ
    return cap_w, values["ilimit_a"], ceiling


def optimum(clusters, values):
    plant = Plant(clusters, values)
    limits = scenario_limits(values)
    best = None
    for entry in range(VF_ENTRIES):
        vcode, fcode = vf_entry(entry)
        if vcode + LL_GUARD_C > 255 or fcode < SAFE_FCODE:
            continue
        found = optimize_entry(plant, limits, entry)
        if found and (best is None or found[0] > best[0]):
            best = found
    return best


# ----------------------------------------------------------------------------
# Table
# ----------------------------------------------------------------------------
def table_columns():
    columns = ["scenario", "cap_w", "mid_w", "slow_w", "ilimit_a", "ceiling_cluster",
               "ceiling_fcode", "uncore_w", "compute_base_w", "ambient_c", "rth_c_per_w",
               "load_line_ohm", "vf_vcode_base", "vf_vcode_step", "vf_fcode_base",
               "vf_fcode_step", "ll_guard_c", "safe_fcode"]
    for key in FIELDS:
        columns += [f"{key}{c}" for c in range(NUM_CLUSTERS)]
    columns += ["opt_tput", "opt_power_w", "opt_volts", "opt_lambda", "opt_current_a"]
    columns += [f"opt_fcode{c}" for c in range(NUM_CLUSTERS)]
    return columns


def table_row(name, clusters, values, best):
    value, ghz, power, volts, lagrange, current = best
    row = [name, values["cap_w"], values["mid_w"], values["slow_w"], values["ilimit_a"],
           int(values["ceiling_cluster"]), values["ceiling_fcode"], values["uncore_w"],
           values["compute_base_w"], values["ambient_c"], RTH_C_PER_W, LOAD_LINE_OHM,
           VF_VCODE_BASE, VF_VCODE_STEP, VF_FCODE_BASE, VF_FCODE_STEP, LL_GUARD_C, SAFE_FCODE]
    for key in FIELDS:
        row += [cl[key] for cl in clusters]
    row += [round(value, 3), round(power, 3), round(volts, 5), round(lagrange, 3),
            round(current, 2)]
    row += [round(f / FCODE_STEP_GHZ, 2) for f in ghz]
    return [f"{v:g}" if isinstance(v, float) else str(v) for v in row]


# ----------------------------------------------------------------------------
# Reference plant draws
# ----------------------------------------------------------------------------
# Draw table keys and their values when a scenario leaves them out, the
# power unit at GAIN 0x4000 and the share of the cap that the optimum may use
DRAW_TABLE_KEYS = {"vf_fcode_base": 128, "vf_fcode_step": 5, "vf_vcode_base": 40,
                   "vf_vcode_step": 7, "vf_top_entry": 25}
DRAW_ZONE_KEYS = {"hot_zone_mask": 0, "therm_floor": 255}
DRAW_GAIN = 0x4000
DRAW_CAP_SHARE = 0.995


# A fractional voltage step is rounded down, with a small offset so that a
# whole product is never rounded below itself
def draw_entry(values, i):
    i = min(i, int(values["vf_top_entry"]))
    vcode = int(values["vf_vcode_base"] + values["vf_vcode_step"] * i + 1e-6)
    return vcode, int(values["vf_fcode_base"] + values["vf_fcode_step"] * i)


def draw_unit_w(values):
    return values["sense_v_full"] / 4095.0 * values["sense_i_full"] / 4095.0 * 2.0 ** 24 / DRAW_GAIN


def draw_volts(values, code):
    step = ((values["vmap_high_v"] - values["vmap_low_v"])
            / (values["vmap_high_code"] - values["vmap_low_code"]))
    return values["vmap_low_v"] + step * (code - values["vmap_low_code"])


# Power at an entry is uncore + V^2/100 * sum(C * f), with C in whole nF, so
# the cap is a whole budget of C*f and a knapsack over it is exact
def draw_optimum(clusters, values):
    ceff = [cl["ceff"] for cl in clusters]
    if any(c != int(c) for c in ceff):
        sys.exit("reference plant draws need whole nF")
    ceff = [int(c) for c in ceff]
    for key, default in {**DRAW_TABLE_KEYS, **DRAW_ZONE_KEYS}.items():
        values.setdefault(key, default)
    f_lo = draw_entry(values, 0)[1]
    hot = int(values["hot_zone_mask"])
    cap_w = values["cap_units"] * draw_unit_w(values) * DRAW_CAP_SHARE
    best = None
    for entry in range(int(values["vf_top_entry"]) + 1):
        vcode, top = draw_entry(values, entry)
        v = draw_volts(values, vcode)
        budget = int(np.floor((cap_w - values["uncore_w"]) * 100.0 / (v * v) + 1e-9))
        if budget < f_lo * sum(ceff):
            continue
        # value[k]: best throughput with sum of C*f at most k; choice per cluster
        value = np.zeros(budget + 1)
        choices = []
        for c, cl in enumerate(clusters):
            high = min(top, int(values["therm_floor"])) if hot >> c & 1 else top
            codes = np.arange(f_lo, max(f_lo, high) + 1)
            gains = np.minimum(codes / 100.0 * cl["opc"], cl["mem"])
            after = np.full(budget + 1, -np.inf)
            pick = np.zeros(budget + 1, dtype=int)
            for f, gain in zip(codes, gains):
                used = ceff[c] * int(f)
                if used > budget:
                    break
                trial = np.full(budget + 1, -np.inf)
                trial[used:] = value[:budget + 1 - used] + gain
                better = trial > after
                after[better] = trial[better]
                pick[better] = f
            choices.append(pick)
            value = after
        k = int(np.argmax(value))
        if best is None or value[k] > best[0] + 1e-9:
            fcodes = [0] * len(clusters)
            for c in reversed(range(len(clusters))):
                fcodes[c] = int(choices[c][k])
                k -= ceff[c] * fcodes[c]
            power = values["uncore_w"] + v * v / 100.0 * sum(
                ceff[c] * fcodes[c] for c in range(len(clusters)))
            best = (float(value.max()), entry, v, power, fcodes)
    return best


def draw_columns():
    columns = ["scenario", "cap_units", "unit_w", "uncore_w", "vmap_low_code", "vmap_low_v",
               "vmap_high_code", "vmap_high_v", *DRAW_TABLE_KEYS, *DRAW_ZONE_KEYS]
    for key in ("ceff", "opc", "mem"):
        columns += [f"{key}{c}" for c in range(NUM_CLUSTERS)]
    columns += ["opt_tput", "opt_entry", "opt_volts", "opt_power_w"]
    columns += [f"opt_fcode{c}" for c in range(NUM_CLUSTERS)]
    return columns


def draw_row(name, clusters, values, best):
    value, entry, volts, power, fcodes = best
    row = [name, values["cap_units"], draw_unit_w(values), values["uncore_w"],
           values["vmap_low_code"], values["vmap_low_v"], values["vmap_high_code"],
           values["vmap_high_v"]]
    row += [values[key] for key in (*DRAW_TABLE_KEYS, *DRAW_ZONE_KEYS)]
    for key in ("ceff", "opc", "mem"):
        row += [cl[key] for cl in clusters]
    row += [round(value, 3), entry, round(volts, 5), round(power, 3)] + fcodes
    return [f"{v:.10g}" if isinstance(v, float) else str(v) for v in row]


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--cases", default=str(Path(__file__).resolve().parent))
    parser.add_argument("--out", default=None)
    parser.add_argument("--draw-out", default=None)
    args = parser.parse_args()

    cases = Path(args.cases)
    out = Path(args.out) if args.out else cases / "climb_optimum.tsv"
    draw_out = Path(args.draw_out) if args.draw_out else cases / "climb_draw_optimum.tsv"
    lines = ["# Generated by climb_optimum.py from the steady climb_*.scn scenarios; "
             "do not edit", "\t".join(table_columns())]
    draw_lines = ["# Generated by climb_optimum.py from the climb_draw_*.scn scenarios; "
                  "do not edit", "\t".join(draw_columns())]
    for path in sorted(cases.glob("climb_*.scn")):
        name, clusters, values, phases = read_scenario(path)
        if "cap_units" in values:
            best = draw_optimum(clusters, values)
            if best is None:
                sys.exit(f"{path}: no entry fits cap_units = {values['cap_units']}")
            draw_lines.append("\t".join(draw_row(name, clusters, values, best)))
            print(f"{name}: {best[0]:.1f} ops/ns at entry {best[1]}, {best[3]:.1f} W, "
                  f"codes {' '.join(str(f) for f in best[4])}")
            continue
        if phases or "cap_w" not in values or values.get("optimum", 1.0) == 0.0:
            continue
        values.setdefault("mid_w", NO_WINDOW_LIMIT_W)
        values.setdefault("slow_w", NO_WINDOW_LIMIT_W)
        values.setdefault("ilimit_a", NO_CURRENT_LIMIT_A)
        values.setdefault("ceiling_cluster", NO_CEILING_CLUSTER)
        values.setdefault("ceiling_fcode", NO_CEILING_FCODE)
        best = optimum(clusters, values)
        if best is None:
            sys.exit(f"{path}: no operating point meets cap_w = {values['cap_w']}")
        lines.append("\t".join(table_row(name, clusters, values, best)))
        print(f"{name}: {best[0]:.1f} ops/ns at {best[2]:.1f} W, {best[5]:.1f} A, "
              f"multiplier {best[4]:.2f}, {best[3]:.4f} V, codes {' '.join(f'{f / FCODE_STEP_GHZ:.1f}' for f in best[1])}")
    out.write_text("\n".join(lines) + "\n")
    draw_out.write_text("\n".join(draw_lines) + "\n")
    return 0


if __name__ == "__main__":
    sys.exit(main())
