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

- APB4 register file with no wait state for flop registers (CTRL excepted
  while its events wait for the log), byte strobes,
  shadowed policy registers committed atomically at an epoch boundary,
  table-class registers writable only while disabled, an enable check of both
  V/F tables, the safe point and a usable compute entry, a commit while
  enabled that leaves no usable compute entry reported in TABLE_ERR_INFO, the
  interrupt status and the log, write-one-to-clear interrupt status and a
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
  current filter, headroom, and a fast frequency ceiling that watches all
  three windows and the current and starts from the highest code a cluster
  holds or is being moved to. The ceiling is inactive in thermal-only mode,
  whose grants do not use it. λ is the climber's price of a watt: it moves
  once per pair by the climber's asks less its headroom, and is held at its
  floor while no climbing mode runs. The compute power falls back to the
  proxy's rail estimate while the compute telemetry is stale.
- Climber: simultaneous perturbation of the eight clusters with an LFSR sign
  pattern in paired epochs, both halves of a pair held at one V/F entry of
  the shared rail, work and power measured from a settle point, throughput
  and power gradients filtered per cluster, a band test for workload phase
  changes, a step rule that acts only where the raw and filtered directions
  agree, elasticity against κ in both modes, a knee floor in
  energy-efficiency mode that follows a falling knee, entry crossings
  decided from two proxy rail estimates and λ (a crossing down only when
  every cluster of the top entry asks down), a step budget from the present
  power and the present compute current with step-ups halved until they fit,
  parked clusters reported, adaptive step sizes that do not grow after a
  budget cut, price steps down left untaken while the headroom left after the
  asks covers one step and no crossing up passes its λ test, anti-windup
  against the other ceilings, bases held δ below an active limiter ceiling
  while λ is at its floor, and every pair-end
  product on one time-shared 16×16 multiplier of two stages. One set of
  firmware settings, the reset values, serves every workload class, cap and
  LFSR seed
  (specification, section 14.12).
- Arbiter: per-cluster minimum over mode request, limiter, thermal and
  overcurrent ceilings and the firmware maximum, with the compute rail target
  from 32 parallel compares plus a load-line guard, in three pipeline stages.
- Sequencer: two rail controllers and eight clock channels running
  concurrently, voltage before frequency on the way up and after it on the way
  down, one code in flight per rail with retries and an acknowledge drain
  time, divider hops and relocks with VCO tracking (a code pinned after an
  enable becomes known at the first exact relock, and at rest in fixed and
  thermal-only modes by a dip of one code), the throttle bridge,
  deferral of increases during droop, clock and regulator faults, and the
  safe point.
- Reset: synchronous, with every output idle in each cycle with `rst_n` low,
  the first included, because each output flop is gated by `rst_n`, and a
  reset value of the enable's quiet period that covers the longest regulator
  and relock timeouts at their reset settings.
- Log: residency per cluster and V/F point in a 256×32 RAM by
  read-modify-write, per-rail residency in flops, 48-bit energy accumulators
  with a snapshot on the low-word read, and a 128-entry event FIFO in a
  128×64 RAM fed by four-deep per-source event queues served in turn. The
  register file and the thermal and droop units hold an event until the log
  takes it, and only a full queue drops and counts. A sequencer event raised
  while its slot still holds one not yet presented is dropped uncounted.
  The queues take nothing while the log is in reset. A CTRL write waits while an event
  of the register file waits for the log.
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

It runs `make lint elab`, then the regression, the Verilator rows, the
mutants and the proofs side by side. Every simulation, proof and C++ compile
among them takes one of `JOBS` job slots (`scripts/jobslots.py`, `JOBS`
defaults to the core count), so together they never run more jobs than there
are cores, and the Verilator builds are served first because they head the
longest path. `.ci/run` prints the core count and, at its end, the wall time,
CPU time and machine load of each part (tools check, lint, elab, the
simulator regression, each Verilator build, the Verilator rows with the
coverage gate, the proofs and the mutants), also when it fails.

`lint` runs Verilator `-Wall` and slang on the shipped build, with and without
the bound checkers. `test` runs every row of `dv/regress.list` and
`dv/regress_*.list` in the simulator with assertions on (`make regress`), and
the rows of `dv/vtest.list` in a Verilator build of the same testbench with
line, branch and cover-point coverage (`make vtest`): every droop and thermal
row, the directed test of every cover point and short rows of every other
unit. `make vtest` fails when line or branch coverage of the RTL is below
90 % after the exclusions of `dv/coverage_waivers.tsv` (each with its
reason), or when a cover point of the bound checkers is unhit. In the
Verilator build the design, the checkers and the testbench's clocked and
combinational blocks are compiled at `-O1`, the files that hold only the
testbench's test process at `-O0`, and the Verilator runtime at `-O2`. Both
runners judge rows by one definition, `scripts/verdict.py`. `+RANDSTATE`
rows start from random flop values in both simulators. The climber's target
rows run in CI at the shipped LFSR seed. Their rows at the second and third
seeds (the suffixes `_seed2` and `_seed3`: every `climb_opt_*` scenario, both
energy-efficiency targets, `climb_r6_effic_knee` and `climb_r7_range`) are in
`dv/seeds.list` and run by `make test-seeds`, outside CI. `elab` checks the
whole design for latches, combinational loops and undriven or multiply driven
nets. `mutants` applies each row of `dv/mutants/mutants.tsv` to a copy of
`rtl/` and runs its test, or reruns its equivalence proof. `formal` runs the
proofs listed in `formal/properties.list`.

Outside CI, `make synth` synthesizes and times the design at the slow corner,
prints every unit's worst slack and checks the enable census of the proxy,
limiter and climber against the synthesized flops. `SYNTH_SEED` changes the
gate order of synthesis, which moves the worst slack by up to about 200 ps.
`make pnr` synthesizes the block again for the layout flow, places and routes
it whole for ASAP7 at both corners, proves the routed netlist equal to the
RTL, runs the rows of `dv/gls/gls.list` (or `GLS_LIST`) on the routed netlist
beside the RTL, and prints the layout summary with the slack of every corner,
the verdicts, the step times and the hold-buffer count by path class. `make
coverage` runs every row of the regression lists and `dv/seeds.list` in
Verilator and measures line, branch and cover-point coverage. It resumes row
by row on the same build and says how many rows its figure includes, marking
a figure of fewer than all rows as partial. `make optimum` regenerates the
climber's optimum table with SciPy, and `make mutant-draw` and `make
mutant-prune` add and prune mutant rows.

## Measured results

The figures below were measured on this tree, except where a row says
otherwise. Each names the make target that printed it. Targets are the
requirements' figures.

| Figure | Measured | Target | Target run |
| --- | --- | --- | --- |
| Regression in the simulator | 308 of 317 rows pass; the other 9 are the known failures `climb_r17_inside_entry`, `climb_r19_cap_cut`, `climb_r21_never_fits`, `climb_r22_falling_knee_steep`, `climb_r25_knee_member`, `climb_r27_settled_steps`, `climb_unit_cross_current`, `climb_draw_hetero_from_effic` and `climb_draw_hetero_hot_from_thermal`; the 33 rows of `dv/seeds.list` all pass | all pass | `make test`, `make test-seeds` |
| Regression rows in Verilator (`dv/vtest.list`), built with coverage | 76 of 76 rows pass: every droop and thermal row, the directed test of every cover point, a one-cycle reset in mid-traffic and short rows of every other unit | all pass | `make test` |
| Stretch latency after a droop crossing, worst over every top-level row (`droop_random_1` to `_3`: 4,681 crossings) | 2 cycles | at most 4 | `make test` |
| Throttle pins after the compute overcurrent alert, worst over every top-level row | 2 cycles | at most 4 | `make test` |
| Fast-window power over the cap, steady fixed mode (`cap_steady`) | 0.00 % (mean 2.85 % under) | at most 2 % | `make test` |
| Recovery after a cap step (`cap_step`) | 1.58 fast windows, undershoot 4.29 % | 2 fast windows | `make test` |
| Recovery after a workload step (`workload_step`) | 0.56 fast windows, undershoot 2.39 % | 2 fast windows | `make test` |
| Recovery after random cap steps (`power_random_*`, five rows) | 0.90 to 1.70 fast windows | 2 fast windows | `make test` |
| Recovery after a raise completes on stale telemetry (`proxy_r12_outstanding_raise`) | 1.22 fast windows, peak 9.49 % over | 2 fast windows | `make test` |
| Recovery after an unacknowledged raise on stale telemetry (`proxy_stale_ack_timeout`) | 0.00 fast windows, never over the cap | 2 fast windows | `make test` |
| Slow-window power over a slow limit in fixed mode (`mid_slow_limits_fixed`) | −1.38 % | at most 2 % | `make test` |
| Fast window over the cap after three cap steps on a random table, and after a small load step (`limit_cap_steps`, `limit_window_resolution`) | 0.51 % at most; 0.02 %, back under the cap in 1.35 fast windows | at most 2 %, two fast windows | `make test` |
| Power over the cap, both rails near full scale, unequal gains | 0.00 % | at most 2 % | `make test` |
| Cap-and-climb throughput, % of the SciPy optimum, lowest pair ending after epoch 60 (the rows run to epoch 80), one set of settings, start code 80, worst of three LFSR seeds (`climb_opt_*`, `_seed2`, `_seed3`) | compute 98.92 / 98.88, memory 98.24 / 98.47, mixed 98.51 / 98.13, heterogeneous 98.62 / 98.84 (low / high cap), entry-top park 98.60, exchange 98.38 | at least 97 % in every pair ending after epoch 60 on a steady workload and cap | `make test`, `make test-seeds` |
| Cap-and-climb throughput on the filed reference plant (`climb_draw_*`: compute-bound, heterogeneous and memory-bound draws, 12 random draws, after energy-efficiency and thermal-only mode, after a cap raise, an overcurrent alert, hot zones and a safe request, and three draws on a wider compute table, from fixed mode, after energy-efficiency mode and with hot zones after thermal-only mode), % of the exact integer optimum, lowest pair after epoch 60 | 30 of 32 rows pass: compute 99.48, heterogeneous 98.95, memory 99.07, random draws 97.50 or more (random12 98.46), compute after a cap raise 97.56 (97.59 to 98.66 at LFSR seeds 2 to 6, `dv/seeds.list`), compute and heterogeneous after thermal-only mode 99.49 and 98.97, every recovery after an alert, hot zones or a safe request 98.91 or more, the wide-table compute draw from fixed mode 99.15 and heterogeneous draw after energy-efficiency mode 97.34; energy-efficiency mode on the memory draw against the uncapped fixed top point 57.36 % less energy at 0.00 % loss. 2 known failures: heterogeneous from energy efficiency 88.67, wide-table heterogeneous with hot zones after thermal-only mode 93.91 (96.13 at epoch 60) | at least 97 %; 15 % less energy at most 2 % loss | `make test`, `make test-seeds` |
| Cap stepped low to high and back in mid-climb (`climb_cap_step_compute`, `climb_cap_step_hetero`), lowest pair after epoch 60 of each cap, % of its optimum | compute 98.92, 99.47, 98.56; heterogeneous 98.68, 98.85, 98.81; fast window back under the cap within two fast windows after every step | at least 97 %, two fast windows | `make test` |
| Review cases of λ as the price of a watt, lowest pair after epoch 60 | optimum inside an entry 98.59 % with no rail command in the last 15 pairs, but λ spreads by 132 against a band of 61 (`climb_r17_inside_entry`, a known failure); current limit binding 99.17 %, entry 15, current 2.11 % under its limit (`climb_r18_current_limit`); into cap-and-climb from energy efficiency, thermal-only and fixed 99.04, 98.25, 98.52 % (`climb_r20_*`); 20 % cap cut 99.21 %, 6 pair-clusters below the new optimum and λ late by 13 pairs (`climb_r19_cap_cut`, a known failure); λ at its clamp in 18 pairs (`climb_lambda_clamp`) | as each test states | `make test` |
| Current limit binding with the optimum one entry above the present one (`climb_r28_current_entry`) | 99.16 % lowest pair after epoch 60, current 3.23 % under its limit, the limiter's current ceiling never active in the last 15 pairs | 97 %, within the limit, never active | `make test` |
| Review cases of poorer clusters and λ's settling, lowest pair after epoch 60 | a crossing that can never fit: 97.91 %, but the poorer clusters more than one step from their optimum in 8 pair-clusters (`climb_r21_never_fits`, a known failure); with a memory-bound cluster at its knee: 96.19 %, 8 pair-clusters away (`climb_r25_knee_member`, a known failure); grown steps meeting the cap: no base more than one step below the optimum (`climb_r26_grown_steps`); a 20 % cap raise: 98.29 %, no crossing above the new optimum's entry (`climb_r26_cap_raise`); cap cut and raise after 15 settled pairs: λ outside its band for 15 and 13 pairs (`climb_r27_settled_steps`, a known failure) | as each test states | `make test` |
| Fast window over the cap in the same runs, and from the lowest code with the largest step bound (`climb_r13_*`) | 0.00 % in every row | at most 2 % | `make test` |
| Energy-efficiency mode, memory-bound, against the fixed top point, worst of three seeds (`climb_effic_target` from the top code, `climb_effic_target_low` from code 80) | 62.68 % less energy per operation at 0.03 % throughput loss; 67.25 % at 0.04 % | at least 15 % less, at most 2 % loss | `make test`, `make test-seeds` |
| Memory-bound clusters parked with the − half at or above the knee (`climb_r6_effic_knee`, three seeds) | 8 of 8 at every seed | 8 of 8 | `make test`, `make test-seeds` |
| Climb across the frequency range (`climb_r7_range`, three seeds) | 8 pairs at every seed | within 12 pairs | `make test`, `make test-seeds` |
| Knee floor after a knee falling from code 120 to 100 without a phase flag (`climb_r22_falling_knee`) | every − half within δ above the new knee 12 pairs after the fall, none moved at the steady knee | within the specification's 12 pairs | `make test` |
| Knee floor after a knee falling two codes a pair (`climb_r22_falling_knee_fast`) | every − half at most 2 codes above the new knee 12 pairs after the fall, none moved at the steady knee | within the specification's 12 pairs | `make test` |
| Flop-cycles with register enables low, steady cap-and-climb (`climb_enable_fraction`) | limiter 99.71 %, proxy 97.02 %, climber 99.78 % | at least 90 % each | `make test` |
| Proxy error after calibration against measured compute power (`proxy_accuracy_steady`, `_step`) | 0.59 % steady, settled in 145 µs; 0.78 % stepping, settled in 149 µs | none given | `make test` |
| Rail estimate answer after the climber's request (`proxy_rail_estimates`) | T + 372 cycles of the round, at most 563 cycles at 400 cycles per µs | none given | `make test` |
| Compute load-line drop at the current limit (`r3_max_current`) | 70.5 mV against an 80 mV guard | within the guard | `make test` |
| Log read wait states, worst (`log_read_timing`) | 6 | at most 8 | `make test` |
| Events of the register file with the other queues busy: 96 CTRL writes, one every two cycles, enabling, disabling and refused (`log_ctrl_burst`); back-to-back commits with no usable entry (`log_commit_burst`); register-file events into a full FIFO (`log_full_fifo_regs`) | 96 of 96 events logged in the model's order, LOG_DROP 0; 84 of 84; the drops section 15.4 gives for a full FIFO and no loss once reads make room | no event lost while the FIFO has room | `make test` |
| Outputs in reset, every top-level row from unknown or random flop values | every output idle in every cycle with `rst_n` low, the first included | idle, specification section 4 | `make test` |
| Event collector service bound (`service_bound`) | proved unbounded by induction at depth 4; the same harness with a bound of 11 fails at step 15 | 12 cycles, as specified | `make formal` |
| Resets of one, two and three cycles with every unit busy, each followed by an APB read in the first cycle out of reset (`reset_mid_traffic_1cyc`, `_2cyc`, `_3cyc`, three seeds each) | every row passes with every bound checker bound, in the simulator and, at one seed, in Verilator | all pass | `make test` |
| One-cycle resets in the cycle after a CTRL.EN write (0 to 2 cycles late), at the epoch tick that takes a pending commit and in the cycle after it, each followed by every register against its reset value (`reset_1cyc_events`) | passes in the simulator and in Verilator with every bound checker bound; with the checkers of the earlier tree it fails on `a_active_loaded`, `a_commit_done_irq` and `a_irq_set_wins` | all pass | `make test` |
| Worst setup slack at 400 MHz, slow corner, per unit, after synthesis, at `SYNTH_SEED` 0 / 1 / 2 / 3 | u_climb 180.7 / 183.3 / 159.9 / 125.8, u_proxy 247.5 / 287.8 / 257.7 / 282.4, u_limit 250.6 / 277.7 / 133.4 / 262.3, u_dvfs 54.3 / 130.4 / 149.2 / 160.0, u_regs 443.6 / 412.0 / 400.6 / 460.4, u_therm 414.3 / 437.3 / 434.5 / 398.6, u_timebase 360.4 / 362.7 / 361.1 / 273.9, u_log 462.5 / 354.5 / 177.4 / 396.8, u_arb 460.2 / 423.9 / 275.5 / 430.8, u_telem 543.3 / 621.7 / 589.0 / 633.6, u_droop 1048.8 / 926.6 / 1003.2 / 979.0, ports 737.9 / 554.3 / 741.7 / 684.9 ps | positive; u_climb at least +100 ps | `make synth` |
| Flops per unit | u_climb 9177, u_regs 4996, u_log 4833 (and both RAM macros), u_proxy 3419, u_dvfs 1477, u_therm 1233, u_arb 1206, u_limit 1011, u_droop 525, u_telem 358, u_timebase 59 (28,294 in all) | none given | `make synth` |
| Enable census against synthesized flops | u_proxy equal; u_limit 10 and u_climb 80 flops fewer in synthesis at every seed, each listed with its cause in `syn/flop_census.tsv` (the climber's sign and slot twins as ranges, 77 to 87) | every difference listed | `make synth` |
| Layout, whole block, ASAP7, 400 MHz, after route, a new run on the RTL of commit d99a7aa (unchanged since); no ECO or metal-change script exists | die 51,820 µm², core 50,864 µm², utilization 47.2 %, 174,444 cells, 28,294 flops, 2 macros | none given | `make pnr` |
| Routed setup and hold slack, same layout | setup WNS +412.2 ps at WC, hold WNS +16.0 ps at BC; setup +785.9 ps at BC, hold +40.4 ps at WC; TNS 0 at every corner; 0 unrouted nets, 0 router DRC violations | no negative slack at either corner | `make pnr` |
| Hold buffers inserted by the layout, same layout | 188: 31 flop to flop, 80 flop to RAM macro, 77 from the port bus `act_count` | none given | `make pnr` |
| Routed netlist against the RTL, same layout | proved equal, RAM macros compared at their pins | proved | `make pnr` |
| Gate-level rows from unknown flop values, same layout (`dv/gls/gls.list`, four at a time) | `smoke` (5 s), `droop_hysteresis_boundary` (912 s), `gls_safe_point` (1,244 s) and `gls_climb_pairs` (1,610 s) pass with no X on any output after reset and no difference from the RTL; the whole `make pnr` took 35 minutes beside other runs on the same machine | every row passes | `make pnr GLS_JOBS=4` |
| Power after route, flow's default activity, same layout | 19.30 mW at WC, 29.60 mW at BC | none given | `make pnr` |
| Line, branch and cover-point coverage of the RTL over the Verilator rows of CI, after the exclusions of `dv/coverage_waivers.tsv` | 97.4 % lines (1,305 of 1,340), 97.2 % branches (1,401 of 1,441), every cover point hit | 90 %, every cover point | `make test` |
| Line, branch and cover-point coverage over every regression row and `dv/seeds.list` | not run on this tree; on the previous tree (291 rows) 98.6 % lines, 98.3 % branches, every one of the 74 cover points hit | 90 %, every cover point | `make coverage` |
| Proofs (`formal/properties.list`) | 38 of 38 pass: 36 unbounded by induction or PDR, among them `voltage_first` for each of the eight clusters, `one_in_flight`, `request_effective` (every request's effective code against the VCO state seen at the pins, cluster 0), the collector's order, drop rule, round-robin service, 12-cycle service bound and ready in reset, `pair_in_entry` and `pair_entry` for the climber's pair stage, the facts they assume proved on the climber (`pair_schedule`, `pair_table`, `pair_usable`, `pair_tops`, `pair_held`) and on the register file (`table_legal`, `table_held`), and `request_in_entry` for the climber's request selection; `second_code` and `pair_start` are reach checks within depths 40 and 214. 874 s of CPU and 469 s of wall time inside a CI run on 8 cores | all pass | `make formal` |
| Mutants (deliberate test bugs, `dv/mutants/mutants.tsv`) | 45 killed, 6 proved equivalent (5 by eqy, M031 by a SymbiYosys miter of the proxy), 1 waived as equivalent (M044), of 52; every unit has three rows or more except the RAM wrapper (two); M055, M056 and M058 sit in the crossing fit's poorer-cluster test (every cluster counted, the ratio sign inverted, the elasticity condition dropped), M057 in λ's sign history, M059 to M063 in the limited steps down (crossing exemption dropped, the compare made strict, the full step always taken, the elasticity condition dropped, the step-size halving skipped) | every row killed or proved equivalent, at most two waived | `make mutants` |
| CI run of `.ci/run` on 8 cores, clean clone, empty HOME | passes in 20 min 28 s (8,700 s of user CPU): regression 308 of 317 with the 9 known failures, Verilator rows 76 of 76 with the coverage gate met (4,198 s of CPU), proofs 38 of 38, mutants 45 killed and 6 equivalent of 52; run on this tree less the README's CI and layout lines | within 30 minutes | `.ci/run` |
| CI run of `.ci/run` on 2 cores (`taskset`, `nproc` 2), clean clone, empty HOME, the other six cores idle but for a few short rows | not run on this tree. An earlier tree passed in 64 min 16 s; its 8-core run took 7,628 s of user CPU against 8,700 s on this tree, 14 % more, which gives about 73 minutes | within 90 minutes | `.ci/run` |
| RTL size | 17,122 lines in 72 files, plus 4,888 lines of bound checkers | 16,000 to 20,000 (a guide) | |

## Known issues

Each line below is a missed target, a failing test, a check not in place, or a
weakness found by a test, a review or by reasoning.

- The filed reference plant's draws (`climb_draw_*` in
  `dv/regress_climb.list`) miss their target in 2 of 32 rows, each marked
  xfail with its figures, all with PROXY_VMAP programmed for the plant. In
  `hetero_from_effic` the 30 epochs of energy-efficiency mode leave cluster
  1 alone at the top of entry 23. Its own steps up keep the full step's entry
  one above the pair's, so no crossing down is ever tested (section 14.6.3),
  the rail stays at entry 23 against an optimum at entry 19, and four
  clusters go to F_LO (88.67 % in the lowest pair after epoch 60). In
  `hetero_hot_from_thermal` (four clusters of 1200 and four of 560
  operations per cycle, five zones hot at THERM_FLOOR 205, six epochs of
  thermal-only mode) every base sits at 173 to 175 on entry 20 while λ
  rises by about 40 a pair to 667. The three hot 560-operation clusters then
  step down with doubling steps to F_LO while the richer clusters cross up
  one entry a pair. Those crossings pass their λ test, so section 14.7.7
  does not limit the steps, and about 1,000 budget units stay unused for
  four pairs (96.13 % at epoch 60, 93.91 % in the lowest later pair).
- The sequencer's event slots drop an event raised while the slot still
  holds one not yet presented, without a LOG_DROP count (specification,
  section 10.8).
- `climb_r21_never_fits` fails on its poorer-cluster check: its two poorer
  clusters end more than one step from their optimum of 78 in 8
  pair-clusters (97.91 % in the lowest pair after epoch 60). A cluster that
  the climber never moves keeps a pinned VCO code, and goals of 1 and 2
  never dip.
- The sequencer's tightest path after synthesis runs from SAFE.FCODE
  through the safe-point select of the grant, the compares of a pinned VCO
  code and the goal select to a clock channel's request code: 54.3 to
  160.0 ps of slack over `SYNTH_SEED` 0 to 3, against 111.3 ps or more
  before the exact relocks from a pinned code. The routed block has a
  positive margin at WC (see the layout rows below).
- The sequencer decides no increase and no compute lowering in any epoch
  tick, which costs one cycle an epoch, although only a tick that applies a
  guard commit needs the hold.
- `climb_r17_inside_entry` fails on λ's spread only (it passed before the
  rules of R21 to R28): no rail command in the last 15 pairs and 98.59 % in
  the lowest pair after epoch 60, but λ spreads by 132 in the last 15 pairs
  against a band of 61. A trace of the row on an
  earlier tree shows all eight clusters at the entry top from pair 11, where the
  crossing can never fit and asks nothing, so λ stays at its floor. The power
  then creeps over the budget level with nothing asked, and λ rises by only
  3 to 11 a pair. At pair 22 the limiter's ceiling pulls every cluster to
  158, each then asks one step that the budget cannot take, and λ climbs by
  about 20 a pair toward the clusters' own ratio. LAMBDA_SHIFT 4 passed this
  row on an earlier tree but lowered the exchange scenario to 94.84 % and
  `climb_r20_from_thermal` to 89.86 %.
- `climb_r19_cap_cut` fails: after a 20 % cap cut in mid-climb 6
  pair-clusters end more than one step below the new optimum and λ is
  outside the test's band for 13 pairs (99.21 % in the lowest pair after
  epoch 60), against none. After the
  cut the error alternates between a step's cost and an empty pair, whose
  largest ask of 0 returns the shift to full rate. A variant that compared
  the error with the larger of the pair's asks and the asks of the last
  strobe, so that an empty pair or eight clusters asking together would not
  restart the full rate, was run on a scratch tree against this row, R17,
  R25, R27 and the exchange scenario: R19 grew to 23 pair-clusters below
  and 12 pairs late, and the others did not change, so it was not kept.
- `climb_r27_settled_steps` fails: after a cap cut and a cap raise, each
  after at least 15 settled pairs, λ is outside its band for 15 and 13 pairs,
  against none, for the same reason.
- `climb_r25_knee_member` fails: R21's case with a memory-bound cluster at
  its knee among the six brings the poorer pair down from 143 to its
  optimum of 80 only by pair 28, 8 pair-clusters away (96.19 % in the lowest
  pair after epoch 60).
- The current side of the crossing fit (review R28) never refuses a crossing
  on its own: H already holds the current term at the present voltage, and
  the room under the current limit at the target voltage is at least that
  term on a legal table. A power side without the current term, which the
  review's case needs, is not built. `climb_unit_cross_current` is a known
  failure for that reason.
- The held poorer set of a taken crossing (specification, section 14.6.2)
  decides the outcome in the exchange scenario and in
  `climb_r21_never_fits`, where a model without it differs from the design,
  but no row of the climber's unit testbench depends on it, so its
  one-pair limit and its clear at a start are checked only against the
  model in the top-level rows.
- `climb_r19_thermal` would reach 97 % with no response to the thermal
  ceiling, because the freed power raises the optimum by only about 2 %. Only
  its base check is meaningful.
- The knee floor follows falls of one and two codes a pair within 12 pairs
  (`climb_r22_falling_knee`, `climb_r22_falling_knee_fast`: every down half
  at most 2 codes above the new knee). At five codes a pair, more than δ,
  every down half parks 6 codes above the new knee and stays there
  (`climb_r22_falling_knee_steep` fails). The specification bounds only falls
  of up to one code a pair.
- The range test (`climb_r7_range`) runs with no cap, so it cannot show the
  fast window's margin that the review asks of it; the cap is checked from the
  lowest code in the ten `climb_r13_*` rows instead.
- No reach check from reset covers the climber's proof harness, because its
  first active pair lies about 605 steps deep. The climber rows reach the
  antecedents of its facts in simulation, where the same facts are bound as
  assertions. The pair harness's slot counter is a copy of the budget unit's
  and is not proved equal to it, and the harnesses spell out the slots of the
  208-slot schedule, so a change of the schedule must edit them by hand.
- Mutant M044 (log FIFO) is waived as equivalent without a proof. It acts
  only in the cycle after an event clear, in which the collector, which
  empties its queues on the clear, never writes. A proof would need the
  collector, the FIFO and the 8 kbit RAM together.
- The RAM wrapper has two mutant rows, because only two of its lines carry an
  operator of the draw script's list.
- A CTRL write waits, with `pready` low, while the register file holds an
  event that the log has not taken (specification, section 5.3), and the
  specification gives no bound on that wait while the other queues are busy.
  `log_ctrl_burst` saw waits of up to 6 cycles. The register file's covers of
  a held event and of a waiting CTRL write are not in place, because no row
  of `dv/vtest.list` reaches them and CI fails on an unhit cover;
  `log_ctrl_burst` runs in the simulator only.
- The register-access tests treat the status words of the droop, thermal,
  proxy, climber and log units, and STATUS, IRQ_STATUS, LAMBDA and CEILING, as
  volatile. Their values are checked by each unit's own tests against its
  model, not by the register model.
- The regulator model at slew 0 moves 0.8 µs per code, about 204 µs from code
  0 to 255. The regulator timeout at the reset values of REG_TMO and
  REG_TMO_CODE allows 0.64 µs per code (173.4 µs over 255 codes), and the
  quiet period at the reset value of QUIET (0x1100) lasts 174.1 µs. The reset
  value of QUIET covers the timeouts, as the specification requires (section
  5.4), but not a regulator slower than they allow. Firmware that programs
  longer timeouts for a slower regulator must also write and commit a longer
  QUIET before the first enable after a reset, because a transfer begun
  before the reset may still end during the quiet period.
- The exclusion of the sequencer state case's default arm
  (`rtl/lyr_dvfs_ctrl.sv`) is counted by `+RANDSTATE` rows, which can start
  the 3-bit state register at 6 or 7 and evaluate the case at time 0, before
  reset. This was shown on the sequencer's unit testbench, not in a
  top-level row.
- Port delays count from the clock at one sink of the block's own tree, the
  proxy's first pending flag, by its synthesized name
  (`u_proxy.u_capture.pending_q[0]`), with 60 ps of tree spread taken from
  the hold budgets and added to the setup budgets (specification, section
  17.1). The spread must follow the clock tree, and a rename of that flop
  stops the layout flow. Synthesis, which has no tree, warns about the
  reference pin six times.
- The climber's multiplier takes the budget unit's operands by OR, which
  relies on the budget driving zero outside its own slots and on its slots
  never meeting the gradient or phase pass. Both are checked by assertions
  (`a_budget_operands_zero`, `a_budget_slots_apart`) in simulation only.
- The census of synthesized flops depends on the gate order of synthesis:
  the climber's step register (`u_pair.step_next_q`) loses 8 to 16 sign
  twins and the gradient slot 3 to 5 twins of the phase slot between runs of
  the same RTL (9 and 5 at every `SYNTH_SEED` on this tree, 16 and 4 or 8
  and 3 on earlier trees), so `syn/flop_census.tsv` gives those rows as
  ranges. The RTL keeps the redundant bits.
- At the gate level's speed a row with a commit takes about three quarters
  of an hour to an hour, because the first commit waits for the 100 µs epoch
  set at reset (40,000 cycles), so `gls_safe_point` and `gls_climb_pairs`
  run outside CI.
- Run in Verilator by `make coverage` on an earlier tree, 4 rows that pass
  in the simulator failed, each with 0 mismatches between the design and
  the models: `climb_unit_effic`, `climb_unit_stale_estimates` and
  `climb_unit_sample_edges` (their random stimulus misses the case it is
  meant to reach) and `log_clear_meets_write` (31 log answers checked, 32
  wanted). The two simulators draw different random streams from the same
  seed, which is the likely cause, but these rows were not traced. Only
  `dv/vtest.list` runs in Verilator in CI.
- The Verilator testbench's test process is about 121 MB of C++ compiled at
  `-O0`, because Verilator inlines every testbench task, and every one of the
  build's 432 files loads a 282 MB precompiled header. The build is the
  longest single job of CI. This Verilator does not take `no_inline` for
  tasks from a control file, and at its default optimisation, with module
  inlining off, it had not finished converting `tb` after five minutes of
  CPU, so the build was left as it is. The runtime's assertion control
  lookup, called for every assertion on every cycle, is the costliest
  function of a Verilator row (a fifth to a quarter of its CPU). Compiling
  the runtime at `-O2` and the testbench's clocked and combinational blocks
  at `-O1` took the CPU of the 74 rows from 2,974 s to 2,678 s, for about
  28 s more of build CPU over the three builds, with the same verdicts,
  coverage figures and cover-point hit counts.
- In the top-level testbench the limiter model takes the climber's price
  strobe, asks and headroom from the design, and the climber model takes λ
  from the design, so the λ loop is checked one unit at a time. The strobe,
  the asks, the largest ask and the headroom are each compared with the
  climber model at every pair end. Rows that leave the limiter's ceiling
  unchecked, the climber rows among them, also give the power model the
  controller's ceiling every microsecond, which λ's cut flag reads.
- Every property of every file in `rtl/sva/` was read for reset safety. Each
  look-ahead check (`|=>`, `##n`) starts only in a cycle with `rst_n` high
  and is disabled by `!rst_n`. Each look-back check (`$past`, `$stable`,
  `$rose`, `$fell` or a registered copy) starts after one edge out of reset
  (three for the arbiter's model and `a_est_answers_request`), from the shared
  flag of `rtl/sva/lyr_sva_past.sv`, a count of edges or `$past(rst_n)`, or it
  reads only registers that the checker itself resets. The telemetry check
  `a_pwr_valid_from_tick` looks five cycles back with no such count. It is
  left so, because the reset clears the power sequence, so `pwr_valid` stays
  low for the five cycles after any reset edge and the check cannot fire
  because of reset. The log checker's copy of the FIFO RAM is not reset, and
  a pop only reads entries written since the last reset. No property was
  found unsafe and left unfixed.
- CI on two cores was measured on an earlier tree only, with the other six
  cores of the machine idle (64 min 16 s). This tree's 8-core run took
  12 % more CPU than that tree's (8,540 s against 7,628 s), mostly in the
  Verilator rows, so about 72 minutes are expected. A two-core machine that shares its cores or memory
  with other work will take longer; an earlier tree took 130 minutes with
  `make coverage` on the other six cores.
- Mutant time limits were not checked against the time each mutant's test
  takes.
- The RTL is about 17,000 lines in 72 files, within the 16,000 to 20,000 the
  requirements expect as a guide. The largest climber file,
  `lyr_climb_grad`, holds about 580 lines of logic, near the split size.
- No release is named: `climb_r17_inside_entry`, `climb_r19_cap_cut`,
  `climb_r25_knee_member` and `climb_r27_settled_steps` fail, so λ does not
  yet settle as the review's cases ask, `climb_r21_never_fits` and three
  draws of the filed plant fail, the
  current side of R28 is not built as the review's case needs, and nine rows
  failed in Verilator in the last run of `make coverage`, which was not
  repeated on this tree.
