<!--
  ===========================================================================
  README.md : Lyrebird-PMC overview, build and results
  ===========================================================================
-->

# Lyrebird-PMC

Lyrebird-PMC is a power management controller for a deep-learning training
chip. It controls eight compute-cluster clock domains on a shared compute rail
and the voltage of an uncore rail, on one 400 MHz clock, in ASAP7. Firmware
sets policy, limits and tables over APB4. The controller measures rail power,
limits it over three running-average windows and a current limit, takes the
minimum over all frequency requests, and sequences every voltage and frequency
transition against the regulators and clock generators.

The ports, registers and behaviour are specified in
[doc/interface.rst](doc/interface.rst). The design review is in
[doc/design_review.rst](doc/design_review.rst).

## Block diagram

```
                 +-----------+   active config, tables
  APB4 <-------->| lyr_regs  |-------------------------------------------+
  irq  <---------|           |<--- status, counters, interrupt sources   |
                 +-----------+                                           |
                 +-------------+  µs tick, epoch tick                    |
                 | lyr_timebase|------------------------------+          |
                 +-------------+                              |          |
  rail_v/i/valid +-----------+  rail power   +-----------+    |          |
  ------------->| lyr_telem |------------->| lyr_limit |    |          |
  oc_alert ---->|           |--+           |  windows  |    |          |
                 +-----------+  | oc ceiling |  ceiling  |    |          |
                                |            +-----------+    |          |
                                |                 | ceiling   |          |
                                v                 v           |          |
                 FIXED/FMAX  +---------+  grants, rail targets  +----------+
  (climber)  -------------->| lyr_arb |---------------------->| lyr_dvfs |--> freq_code/req
  (thermal)  -------------->|         |<----- held codes -----|          |<-- freq_ack
                             +---------+                       |          |--> reg_cmd
                                                               +----------+<-- reg_ack
```

Units in parentheses are not built yet (see the known issues).

## Features

- APB4 register file with no wait state, byte strobes, shadowed policy
  registers committed atomically at an epoch boundary, table-class registers
  writable only while disabled, an enable check of both V/F tables and the
  safe point, write-one-to-clear interrupt status and a registered `irq`.
- A C register header, `sw/lyr_pmc_regs.h`, checked against the RTL by the
  `regmap_header` test.
- Timebase with a programmable cycles-per-µs divider, epochs of 10 µs to 10 ms
  and the perturbation pair phase.
- Telemetry: median of three per rail, rail power on one shared multiplier
  with a per-rail gain into a common 18-bit power unit, staleness detection,
  and an overcurrent fast path to the arbiter.
- Limiter: three exponentially weighted windows (50 µs to 1 s), a compute
  current filter, headroom, λ, and a fast frequency ceiling that watches all
  three windows and the current, with register enables held low between
  µs events.
- Arbiter: per-cluster minimum over mode request, limiter, thermal and
  overcurrent ceilings and the firmware maximum, with the compute rail target
  from 32 parallel compares plus a load-line guard, in three pipeline stages.
- Sequencer: two rail controllers and eight clock channels running
  concurrently, voltage before frequency on the way up and after it on the way
  down, one code in flight per rail with retries and an acknowledge drain
  time, divider hops and relocks with VCO tracking, the throttle bridge
  request, clock and regulator faults, and the safe point.

## Layout

| Folder | Content |
| --- | --- |
| `rtl/` | RTL, file lists `lyr_pmc.f` and `lyr_pmc_sva.f`, bound checkers in `rtl/sva/`, RAM macro models |
| `dv/` | Testbench, plant models, reference model, tests, scenario files (`dv/tests/cases/`), mutant table |
| `doc/` | Specification and design review |
| `syn/` | Timing constraints |
| `sw/` | C register header |
| `scripts/` | Mutant draw and run |
| `tools/` | Everything that names the team's EDA tools; see [tools/README.rst](tools/README.rst) for versions and which tool runs each step |

## Build and test

The test command, also run by `.ci/run`, is:

```
make lint test elab mutants
```

`lint` runs Verilator `-Wall` and slang on the shipped build. `test` runs every
line of `dv/regress.list` in the simulator with assertions on, then builds the
testbench with Verilator and runs `smoke`. `elab` checks the whole design for
latches, combinational loops and undriven or multiply driven nets. `mutants`
applies each row of `dv/mutants/mutants.tsv` to a copy of `rtl/` and runs its
test. `make synth` synthesizes and times the design at the slow corner.

## Measured results

The figures below were measured on this tree. Each names the make target
that printed it. Targets are the requirements' figures.

| Figure | Measured | Target | Target run |
| --- | --- | --- | --- |
| Regression | 87 of 87 tests pass, plus the Verilator build and `smoke` | all pass | `make test` |
| Fast-window power over the cap, steady fixed mode (`cap_steady`) | 0.00 % | at most 2 % | `make test` |
| Mean power under the cap in the same run | 2.53 % | none given | `make test` |
| Recovery after a cap step (`cap_step`) | 1.26 fast windows, undershoot 3.81 % | 2 fast windows | `make test` |
| Recovery after a workload step (`workload_step`) | 0.68 fast windows, undershoot 2.74 % | 2 fast windows | `make test` |
| Recovery after random cap steps (`power_random_1` to `_3`, 12 steps) | 0.90 to 1.56 fast windows | 2 fast windows | `make test` |
| Slow-window power over a slow limit in fixed mode (`mid_slow_limits_fixed`) | −1.38 % | at most 2 % | `make test` |
| Power over the cap, both rails near full scale, unequal gains | 0.00 % | at most 2 % | `make test` |
| Limiter flop-cycles with the register enable low (`limiter_enable_fraction`) | 99.72 % | at least 90 % | `make test` |
| Compute load-line drop at the current limit (`r3_max_current`) | 70.5 mV against an 80 mV guard | within the guard | `make test` |
| Worst setup slack at 400 MHz, slow corner, per unit | u_regs 224.8 ps, u_timebase 333.2 ps, u_telem 546.3 ps, u_limit 259.8 ps, u_arb 300.1 ps, u_dvfs 97.9 ps | at least 0 | `make synth` |
| Flops per unit | u_regs 4529, u_timebase 58, u_telem 348, u_limit 883, u_arb 1094, u_dvfs 1032 (7944 in all) | none given | `make synth` |
| Line and branch coverage of the landed units, merged from 75 of the 87 rows (the run was stopped before the slowest power rows) | 97.8 % lines, 96.5 % branches | 90 % (not a CI target yet) | `make coverage` |
| Mutants (deliberate test bugs, `dv/mutants/mutants.tsv`) | 17 killed, 4 proved equivalent, of 21; none waived | every row killed or proved equivalent, at most two waived | `make mutants` |

The droop bound, the climber's 97 % and 15 % targets, and the enable-low
figures of the proxy and climber belong to units that are not built yet.

## Known issues

Each line below is a feature not yet built, a missed or unmeasured target, or
a weakness found by a test, a review or by reasoning.

- The power proxy is not built. The top ties its estimate off, so while the
  compute telemetry is stale the limiter uses the last fresh compute power.
- The climber is not built. Its requests are tied to 255, so cap-and-climb and
  energy-efficiency modes follow FMAX under the limiter ceiling.
- The thermal unit is not built. Its ceilings are tied to 255, there is no
  trip, and `emergency_shutdown` stays low.
- The droop response is not built. `stretch_req` and `throttle_level` stay 0,
  so the overcurrent fast path and the sequencer's throttle bridge do not yet
  reach the pins (the bridge request is visible on the internal link only).
  Upward transitions are never deferred for droop.
- The log is not built. Its register windows (0x800 to 0xFFC) answer with
  PSLVERR and read data 0, and events and residency are not recorded.
- The targets that need those units are not measured: a stretch within 4
  cycles of every droop crossing, 97 % of the constrained optimum in
  cap-and-climb mode (there is no optimum table yet), 15 % lower energy per
  operation in energy-efficiency mode, and 90 % disabled enables in the proxy
  and climber.
- The coverage and formal targets and `make pnr` are not in place yet.
- The sequencing model expects a safe-point entry when CTRL.EN is cleared
  before start-up has issued a command. The specification (section 10.5)
  now says such a disable commands nothing, as the design does. The model is
  not yet updated, and no regression test clears CTRL.EN in that window.
- `make coverage` takes about 15 to 20 minutes on 8 cores and has not yet
  completed a full run of the list.
- The same-cycle meeting of FAULT_CLEAR with a newly raised fault is specified
  but no test places the two in one cycle.
- `cap_lowered_during_raise` checks the plant invariants but not the
  limiter's ceiling values, because the sequencing model has no limiter.
- The sequencer assumes, after an enable, that a clock generator's VCO code is
  unknown. A cluster whose table top is below 128 then settles one code below
  its grant (`grant_at_table_top_below_128`), by the rule of the
  specification, section 10.3.
- The u_dvfs slack (97.9 ps) is the smallest in the design, and earlier
  synthesis runs showed the limiter's multiplier path moving by up to 250 ps
  between runs after unrelated edits.
