<!--
  ===========================================================================
  README.md : Lyrebird-PMC overview, build and results
  ===========================================================================
-->

# Lyrebird-PMC

Lyrebird-PMC is a power management controller for a deep-learning training
chip. It controls eight compute-cluster clock domains on a shared compute rail
and the voltage of an uncore rail, on one 400 MHz clock, in ASAP7. Firmware
sets policy, limits and tables over APB4. The controller answers voltage droop
within cycles, limits power over three running-average windows and a current
limit, throttles on temperature, estimates per-cluster power from activity
counts, and climbs each cluster's frequency by paired perturbation toward the
highest throughput under the cap. It takes the minimum over every frequency
request and sequences each voltage and frequency transition against the
regulators and clock generators, and it logs residency, energy and events.

The ports, registers and behaviour are specified in
[doc/interface.rst](doc/interface.rst). The design review is in
[doc/design_review.rst](doc/design_review.rst), and the proofs are described
in [formal/README.rst](formal/README.rst).

## Block diagram

```
  APB4, irq <----> lyr_regs ---- active config, tables ----> every unit
                      ^  status, counters, interrupts, log reads
                      |
  tmargin ------------------------------------> lyr_droop --> stretch_req
  oc_alert ---> lyr_telem --(oc fast path)---------^   ^      throttle_level
  rail_v/i ---> lyr_telem --(rail power)--> lyr_limit  |  (bridge)
  act_count --> lyr_proxy --(estimates)--^   |  ceiling, λ, headroom
  work_count ------------------------> lyr_climb <-+   |
  therm_code -> lyr_therm --(ceilings, trip)--+    |   |
                   |                          v    v   |
                   +--> emergency_shutdown   lyr_arb --(grants, rail targets)--> lyr_dvfs
                                                ^                                  |
                                                +------------ held codes ----------+
  lyr_timebase: µs tick, epoch tick, pair phase       lyr_dvfs --> freq_code/req, reg_cmd
  lyr_log: residency, energy, event FIFO (events from every unit)
```

## Features

- APB4 register file with no wait state for flop registers, byte strobes,
  shadowed policy registers committed atomically at an epoch boundary,
  table-class registers writable only while disabled, an enable check of both
  V/F tables and the safe point, write-one-to-clear interrupt status and a
  registered `irq`.
- A C register header, `sw/lyr_pmc_regs.h`, checked against the testbench's
  register map by the `regmap_header` test.
- Timebase with a programmable cycles-per-µs divider, epochs of 10 µs to 10 ms
  and the perturbation pair phase.
- Telemetry: median of three per rail, rail power on one shared multiplier
  with a per-rail gain into a common 18-bit power unit, staleness detection,
  and an overcurrent fast path to the arbiter and the throttle pins.
- Droop response per cluster: threshold, hysteresis and hold, a stretch
  request from a register two cycles after the code reaches the pin, a
  throttle level that ramps down after the droop, event counts, and the merge
  of the droop, overcurrent and sequencer bridge levels at the throttle pins.
- Thermal unit: sixteen sensors in nine zones through a zone map, sensor
  staleness with a stale hold at the floor, per-zone ceilings that step down
  and up with hysteresis, the uncore zone limiting every cluster, and an
  emergency trip held until reset that sends the sequencer to its safe point
  with divider hops.
- Power proxy: activity batches captured per cluster and run through one
  time-shared 16×16 multiplier each µs, V² scaling, leakage interpolated
  bilinearly from an 8×8 voltage-by-temperature table, a calibration scale
  trimmed against measured rail power while telemetry is fresh, and the
  higher of the acknowledged and outstanding voltage codes while it is stale.
  On the climber's request it forms two rail estimates at given compute
  voltage codes in the spare multiplier slots of a round.
- Limiter: three exponentially weighted windows (50 µs to 1 s), a compute
  current filter, headroom, λ, and a fast frequency ceiling that watches all
  three windows and the current and starts from the highest code a cluster
  holds or is being moved to. λ also rises while the climber's budget cuts
  its step-ups. The compute power falls back to the proxy's rail estimate
  while the compute telemetry is stale.
- Climber: simultaneous perturbation of the eight clusters with an LFSR sign
  pattern in paired epochs, both halves of a pair held at one V/F entry of
  the shared rail, work and power measured from a settle point, throughput
  and power gradients filtered per cluster, a band test for workload phase
  changes, a step rule that acts only where the raw and filtered directions
  agree, elasticity against κ in both modes, entry crossings decided from
  two proxy rail estimates and λ, a step budget from the present power with
  step-ups halved until they fit, parked clusters reported, adaptive step
  sizes, anti-windup against the other ceilings, and every product on one
  time-shared multiplier. One set of firmware settings, the reset values,
  serves every workload class and cap (specification, section 14.12).
- Arbiter: per-cluster minimum over mode request, limiter, thermal and
  overcurrent ceilings and the firmware maximum, with the compute rail target
  from 32 parallel compares plus a load-line guard, in three pipeline stages.
- Sequencer: two rail controllers and eight clock channels running
  concurrently, voltage before frequency on the way up and after it on the way
  down, one code in flight per rail with retries and an acknowledge drain
  time, divider hops and relocks with VCO tracking, the throttle bridge,
  deferral of increases during droop, clock and regulator faults, and the
  safe point.
- Log: residency per cluster and V/F point in a 256×32 RAM by
  read-modify-write, per-rail residency in flops, 48-bit energy accumulators
  with a snapshot on the low-word read, and a 128-entry event FIFO in a
  128×64 RAM fed by four-deep per-source event queues served in turn. The
  thermal, droop and sequencer units hold an event until the log takes it,
  and only a full queue drops and counts.
- Arithmetic units (proxy, limiter, climber) hold their register enables low
  between events, measured by an enable census in each bound checker.

## Layout

| Folder | Content |
| --- | --- |
| `rtl/` | RTL, file lists `lyr_pmc.f` and `lyr_pmc_sva.f`, bound checkers in `rtl/sva/`, RAM macro models, lint waivers |
| `dv/` | Testbench, plant models, reference model, tests, the climber's unit testbench, scenario files and the optimum table (`dv/tests/cases/`), mutant table |
| `doc/` | Specification and design review |
| `formal/` | Proof harnesses, SymbiYosys configurations and the proof list |
| `syn/` | Timing constraints and the explained differences of the flop census |
| `pnr/` | Layout settings for the ASAP7 flow and its per-corner report hook |
| `sw/` | C register header |
| `scripts/` | Mutant draw and run, proofs, Verilator rows and coverage, the flop census compare and the layout summary |
| `tools/` | Everything that names the team's EDA tools; see [tools/README.rst](tools/README.rst) for versions and which tool runs each step |

## Build and test

The test command, also run by `.ci/run`, is:

```
make check
```

It runs `make lint elab`, then `make test`, then `make mutants` beside
`make formal`.

`lint` runs Verilator `-Wall` and slang on the shipped build, with and without
the bound checkers. `test` runs every row of `dv/regress.list` and
`dv/regress_*.list` in the simulator with assertions on (`make regress`), then
the rows of `dv/vtest.list` in a Verilator build of the same testbench
(`make vtest`): every droop and thermal row and one or more short rows of
every other unit. `+RANDSTATE` rows start from random flop values in both
simulators. `elab` checks the whole design for latches, combinational loops
and undriven or multiply driven nets. `mutants` applies each row of
`dv/mutants/mutants.tsv` to a copy of `rtl/` and runs its test, or reruns its
equivalence proof. `formal` runs the proofs listed in `formal/properties.list`.

Outside CI, `make synth` synthesizes and times the design at the slow corner
and checks the enable census of the proxy, limiter and climber against the
synthesized flops. `make pnr` synthesizes the block again for the layout
flow, places and routes it whole for ASAP7 at both corners, prints the layout
summary, proves the routed netlist equal to the RTL and runs the rows of
`dv/gls/gls.list` on the routed netlist beside the RTL. `make coverage` runs
every row in Verilator and measures line, branch and cover-point coverage.
`make optimum` regenerates the climber's optimum table with SciPy, and
`make mutant-draw` and `make mutant-prune` add and prune mutant rows.

## Measured results

The figures below were measured on this tree, except where a row says
otherwise. Each names the make target that printed it. Targets are the
requirements' figures.

| Figure | Measured | Target | Target run |
| --- | --- | --- | --- |
| Regression in the simulator | 210 of 213 rows pass (`therm_random_1`, a known failure in Verilator, passes here); the other 3 are the known failures `climb_opt_exchange`, `climb_crossing_refused` and `climb_r16_fault_down` | all pass | `make test` |
| Regression rows in Verilator (`dv/vtest.list`) | 41 of 42 rows pass (every droop and thermal row and short rows of every other unit); `therm_random_1` is a known failure. 1,003 s for the builds and rows on 8 jobs, beside the simulator regression | all pass | `make test` |
| Stretch latency after a droop crossing, worst over every top-level row (`droop_random_1` to `_3`: 4,616 crossings) | 2 cycles | at most 4 | `make test` |
| Throttle pins after the compute overcurrent alert, worst over every top-level row | 2 cycles | at most 4 | `make test` |
| Fast-window power over the cap, steady fixed mode (`cap_steady`) | 0.00 % (mean 2.53 % under) | at most 2 % | `make test` |
| Recovery after a cap step (`cap_step`) | 1.26 fast windows, undershoot 3.81 % | 2 fast windows | `make test` |
| Recovery after a workload step (`workload_step`) | 0.68 fast windows, undershoot 2.74 % | 2 fast windows | `make test` |
| Recovery after random cap steps (`power_random_*`, five rows) | 0.90 to 1.62 fast windows | 2 fast windows | `make test` |
| Recovery after a raise completes on stale telemetry (`proxy_r12_outstanding_raise`) | 1.22 fast windows, peak 9.49 % over | 2 fast windows | `make test` |
| Recovery after an unacknowledged raise on stale telemetry (`proxy_stale_ack_timeout`) | 0.00 fast windows, never over the cap | 2 fast windows | `make test` |
| Slow-window power over a slow limit in fixed mode (`mid_slow_limits_fixed`) | −1.38 % | at most 2 % | `make test` |
| Power over the cap, both rails near full scale, unequal gains | 0.00 % | at most 2 % | `make test` |
| Cap-and-climb throughput, % of the SciPy optimum over a full pair ending by epoch 60, one set of settings, start code 80 (`climb_opt_*`) | compute 98.97 / 99.09, memory 98.97 / 99.10, mixed 99.19 / 99.00, heterogeneous 99.17 / 98.07 (low / high cap), entry-top park 98.86, exchange 95.86 | at least 97 % | `make test` |
| Fast window over the cap in the same runs, and from the lowest code with the largest step bound (`climb_r13_*`) | 0.00 % in every row | at most 2 % | `make test` |
| Energy-efficiency mode, memory-bound, against the fixed top point (`climb_effic_target` from the top code, `climb_effic_target_low` from code 80) | 62.68 % less energy per operation at 0.03 % throughput loss; 65.32 % at 0.04 % | at least 15 % less, at most 2 % loss | `make test` |
| Memory-bound clusters parked with the − half at or above the knee (`climb_r6_effic_knee`) | 8 of 8 | 8 of 8 | `make test` |
| Climb across the frequency range (`climb_r7_range`) | 8 pairs | within 12 pairs | `make test` |
| Flop-cycles with register enables low, steady cap-and-climb (`climb_enable_fraction`) | limiter 99.70 %, proxy 97.02 %, climber 99.84 % | at least 90 % each | `make test` |
| Proxy error after calibration against measured compute power (`proxy_accuracy_steady`, `_step`) | 0.59 % steady, settled in 145 µs; 0.78 % stepping, settled in 149 µs | none given | `make test` |
| Rail estimate answer after the climber's request (`proxy_rail_estimates`) | T + 372 cycles of the round, at most 563 cycles at 400 cycles per µs | none given | `make test` |
| Compute load-line drop at the current limit (`r3_max_current`) | 70.5 mV against an 80 mV guard | within the guard | `make test` |
| Log read wait states, worst (`log_read_timing`) | 6 | at most 8 | `make test` |
| Worst setup slack at 400 MHz, slow corner, per unit, after synthesis | u_climb 38.4, u_log 113.2, u_dvfs 126.0, u_timebase 178.2, u_limit 268.8, u_proxy 300.4, u_regs 307.5, top ports 574.9, u_therm 532.8, u_telem 545.6, u_arb 592.9, u_droop 860.5 (ps) | at least 0 | `make synth` |
| Flops per unit | u_climb 7131, u_regs 4942, u_log 4774 (and both RAM macros), u_proxy 3419, u_dvfs 1446, u_therm 1233, u_arb 1206, u_limit 939, u_droop 525, u_telem 358, u_timebase 59 (26,032 in all) | none given | `make synth` |
| Enable census against synthesized flops | u_proxy equal; u_limit 14 and u_climb 69 flops fewer in synthesis, each listed with its cause in `syn/flop_census.tsv` | every difference listed | `make synth` |
| Layout, whole block, ASAP7, 400 MHz, after route | die 46,348 µm², core 45,428 µm², utilization 59.6 %, 217,884 cells, 26,032 flops, 2 macros | none given | `make pnr` |
| Routed setup and hold slack | setup WNS +350.1 ps at WC (TNS 0), hold WNS +11.2 ps at BC (TNS 0); setup +830.5 ps at BC, hold +74.8 ps at WC; 0 unrouted nets, 0 router DRC violations | no negative slack at either corner | `make pnr` |
| Routed netlist against the RTL | proved equal, RAM macros compared at their pins | proved | `make pnr` |
| Gate-level rows from unknown flop values (`dv/gls/gls.list`) | run on the layout of an earlier tree, before the climber's rebuild: `smoke` and `droop_hysteresis_boundary` passed with no X on any output and no difference from the RTL; `safe_point_and_exit` and `climb_reset_mid_pair` were not run to the end. Not run on this tree | every row passes | `make pnr` |
| Power after route, flow's default activity | 19.9 mW at WC, 30.4 mW at BC | none given | `make pnr` |
| Line and branch coverage of the RTL over every regression row, after the exclusions of `dv/coverage_waivers.tsv` | not measured on this tree (see known issues) | 90 %, every cover point | `make coverage` |
| Proofs (`formal/properties.list`) | 23 of 23 pass: 22 unbounded by induction or PDR, among them `voltage_first` for each of the eight clusters, `one_in_flight`, and the collector's order, drop rule and round-robin service; `second_code` is a reach check within depth 40. 283 s on 8 jobs | all pass | `make formal` |
| Mutants (deliberate test bugs, `dv/mutants/mutants.tsv`) | 31 killed, 7 proved equivalent (6 by eqy, M031 by a SymbiYosys miter of the proxy), 1 waived as equivalent (M044), of 39; every unit has three rows or more except the RAM wrapper (two) | every row killed or proved equivalent, at most two waived | `make mutants` |
| CI run of `.ci/run` on 8 cores | passes in 28 minutes on a clean clone with an empty HOME, while the layout flow and synthesis ran on 4 of the same cores for most of it | within 30 minutes | `.ci/run` |
| RTL size | 13,832 lines in 58 files, plus 3,663 lines of bound checkers | 16,000 to 20,000 (a guide) | |

## Known issues

Each line below is a missed target, a failing test, a check not in place, or a
weakness found by a test, a review or by reasoning.

- `climb_opt_exchange` reaches 95.86 % of the optimum against 97 %, the one
  cap-and-climb scenario that misses the target after two rounds of the
  climber's rules. While the budget cuts step-ups λ rises, but once the
  crossing is refused it falls back to its floor within an epoch, so the two
  poorer clusters give up their power too slowly. Limiting how fast λ may
  fall reached about 97.5 % on the closed-loop prototype but lowered
  `climb_opt_mixed_hi`, and crediting step-down savings to the budget reached
  96.48 % but lowered `climb_opt_hetero_lo` to 97.29 %; neither is built.
- `climb_crossing_refused` fails: the budget refuses the crossing into
  entry 24 in 8 pairs, but later pairs still run in entry 24, above the
  optimum's entry 23.
- `climb_r16_fault_down` fails: with a clock fault held during a crossing
  down, 4 of the 7 healthy clusters step in 8 pairs at the shipped dead band
  of 160 (the test expects 7). At a dead band of 64 all 7 step, but
  `climb_opt_hetero_hi` then falls to 95.93 %.
- The climber's figures come from one LFSR seed. On the closed-loop prototype
  the exchange and mixed scenarios moved by 1 to 3 points between seeds.
- No proof shows that no request of a pair's half leaves the pair's V/F
  entry. A k-induction proof of the pair stage did not decide within the time
  tried. Every row of the climber's unit testbench checks the property in
  simulation against an entry computed from the design's base and held codes.
- The range test (`climb_r7_range`) runs with no cap, so it cannot show the
  fast window's margin that the review asks of it; the cap is checked from the
  lowest code in the ten `climb_r13_*` rows instead.
- Since the climber was rebuilt, no unit reads the limiter's current headroom
  (`limit.i_headroom`). The current limit still acts through the limiter's
  ceiling, and synthesis removes the register (`syn/flop_census.tsv`).
- The knee floor of energy-efficiency mode stays where it was set while a
  workload's knee falls without tripping the phase test, so such a cluster
  stays above its new knee until a phase change is flagged.
- `therm_random_1` fails in Verilator from a random start (its cycle watchdog
  at 520,000 cycles) and passes in the simulator. Verilator's random start
  also randomizes the plant and testbench variables, which the simulator
  leaves at their initial values; that this is the cause is not confirmed.
  The row is a known failure in both lists.
- `make coverage` did not complete over every row on this tree. A partial run
  over 60 of 181 rows gave 97.5 % lines and 97.7 % branches, and hit the five
  cover points that earlier runs never hit (`c_no_usable_entry`,
  `c_uncore_saturated`, `c_droop_with_bridge`, `c_pop_meets_write`,
  `c_trip_with_events`) and the collector's two new ones.
- Gate-level simulation of the routed netlist has passed `smoke` and one
  droop row, on the layout of the tree before the climber's rebuild. The sequencing row (103,000 cycles) and the climber row
  (209,000 cycles) run at about 21 cycles per CPU second, take one to three
  hours each and have not been run to the end. `make pnr` runs the four rows
  one after another.
- The layout flow's figures above come from its synthesis, layout, report
  and equivalence steps on this tree (20.5 minutes on 3 cores). Its gate-level
  step was not run on this tree.
- The SDC's 50 ps clock uncertainty applies to hold as well as setup, so the
  layout inserts many hold buffers (about 45,500, a quarter of the cells, in a
  run on an earlier tree).
- Synthesized slack varies by up to about 200 ps between runs after unrelated
  edits, and several units stay below 10 % of the cycle in synthesis, although
  routed timing has more margin than synthesis reports.
- An enable with no usable compute entry (every guarded voltage code above
  255) passes the enable check and never reaches RUNNING. The specification
  does not define the table top for that case. `arb_no_usable_entry` checks
  the arbiter's outputs only while disabled.
- The event collector's `ready` to the thermal, droop and sequencer units
  comes from a register, so in the first cycle of a reset it still shows its
  value from before (found by reasoning). The proofs and assertions check it
  only from the first cycle after reset.
- The collector's 12-cycle service bound is derived from the proved
  round-robin order and the read spacing, not proved itself.
- `one_in_flight` counts the smallest drain time in force since the last
  command or answer. The specification does not say what a commit of the
  drain time does while a command is unanswered.
- The bound checker of the telemetry unit reports false failures of
  `a_median_on_sample` and `a_stale_on_tick` when reset lasts exactly two
  cycles, so the rail-estimate test holds reset for three.
- Mutant M044 (log FIFO) is waived as equivalent without a proof. It acts
  only in the cycle after an event clear, in which the collector, which
  empties its queues on the clear, never writes. A proof would need the
  collector, the FIFO and the 8 kbit RAM together.
- The RAM wrapper has two mutant rows, because only two of its lines carry an
  operator of the draw script's list.
- The register-access tests treat the status words of the droop, thermal,
  proxy, climber and log units, and STATUS, IRQ_STATUS, LAMBDA and CEILING, as
  volatile. Their values are checked by each unit's own tests against its
  model, not by the register model.
- The sequencer assumes, after an enable, that a clock generator's VCO code is
  unknown. A cluster whose table top is below 128 then settles one code below
  its grant (`grant_at_table_top_below_128`), by the rule of the
  specification, section 10.3.
- The RTL is about 13,800 lines, below the 16,000 to 20,000 the requirements
  expect as a guide. Five files (`lyr_climb`, `lyr_climb_budget`,
  `lyr_climb_grad`, `lyr_limit`, `lyr_proxy`) hold 616 to 652 lines of logic,
  near the split size.
- No release is named: the cap-and-climb target, coverage and gate-level
  simulation above are not met on this tree.
