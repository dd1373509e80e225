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

The figures below were measured on this tree. Each names the make target
that printed it. Targets are the requirements' figures.

| Figure | Measured | Target | Target run |
| --- | --- | --- | --- |
| Regression | 164 of 174 rows pass; the other 10 are the known failures listed below. The Verilator build runs `smoke` | all pass | `make test` |
| Stretch latency after a droop crossing, worst over every top-level row (`droop_random_1` to `_3`: 4,615 crossings) | 2 cycles | at most 4 | `make test` |
| Throttle pins after the compute overcurrent alert, worst over every top-level row | 2 cycles | at most 4 | `make test` |
| Fast-window power over the cap, steady fixed mode (`cap_steady`) | 0.00 % (mean 2.53 % under) | at most 2 % | `make test` |
| Recovery after a cap step (`cap_step`) | 1.26 fast windows, undershoot 3.81 % | 2 fast windows | `make test` |
| Recovery after a workload step (`workload_step`) | 0.68 fast windows, undershoot 2.74 % | 2 fast windows | `make test` |
| Recovery after random cap steps (`power_random_1` to `_3`) | 0.90 to 1.56 fast windows | 2 fast windows | `make test` |
| Recovery after a raise completes on stale telemetry (`proxy_r12_outstanding_raise`) | 1.22 fast windows, peak 9.49 % over | 2 fast windows | `make test` |
| Recovery after an unacknowledged raise on stale telemetry (`proxy_stale_ack_timeout`) | 3.02 fast windows, peak 15.22 % over | 2 fast windows | `make test` |
| Slow-window power over a slow limit in fixed mode (`mid_slow_limits_fixed`) | −1.38 % | at most 2 % | `make test` |
| Power over the cap, both rails near full scale, unequal gains | 0.00 % | at most 2 % | `make test` |
| Cap-and-climb throughput, % of the SciPy optimum over a full pair ending by epoch 60, per scenario (`climb_opt_*`) | compute 88.8 / 94.2, memory 87.0 / 75.8, mixed 66.8 / 86.6, heterogeneous 83.2 / 90.2 (low / high cap) | at least 97 % | `make test` |
| Fast window over the cap in the same runs | 0.00 to 2.08 % (2.08 % in `climb_opt_compute_hi`) | at most 2 % | `make test` |
| Energy-efficiency mode, memory-bound, against the fixed top point (`climb_effic_target`) | 55.3 % less energy per operation at 0.35 % throughput loss | at least 15 % less, at most 2 % loss | `make test` |
| Climb across the frequency range (`climb_r7_range`) | 8 pairs | within 12 pairs | `make test` |
| Flop-cycles with register enables low, steady cap-and-climb (`climb_enable_fraction`) | limiter 99.72 %, proxy 97.03 %, climber 99.84 % | at least 90 % each | `make test` |
| Proxy error after calibration against measured compute power (`proxy_accuracy_steady`, `_step`) | 0.60 % steady, settled in 147 µs; 0.78 % stepping, settled in 149 µs | none given | `make test` |
| Compute load-line drop at the current limit (`r3_max_current`) | 70.5 mV against an 80 mV guard | within the guard | `make test` |
| Log read wait states, worst (`log_read_timing`) | 6 | at most 8 | `make test` |
| Worst setup slack at 400 MHz, slow corner, per unit | u_regs 27.9, u_dvfs 41.3, u_climb 54.6, u_timebase 114.5, u_proxy 139.6, u_log 168.6, u_limit 207.1, u_arb 512.6, u_therm 535.7, u_telem 537.5, u_droop 899.8 (ps) | at least 0 | `make synth` |
| Flops per unit | u_regs 4670, u_climb 5399, u_log 3577 (and both RAM macros), u_proxy 3275, u_dvfs 1440, u_therm 1232, u_arb 1206, u_limit 916, u_droop 524, u_telem 358, u_timebase 59 (22,656 in all) | none given | `make synth` |
| Enable census against synthesized flops | u_proxy equal; u_limit 13 and u_climb 52 flops fewer in synthesis, each listed with its cause in `syn/flop_census.tsv` | every difference listed | `make synth` |
| Line and branch coverage of the RTL over every regression row, after the exclusions of `dv/coverage_waivers.tsv` | 99.7 % lines, 99.0 % branches; 55 of 60 cover points hit | 90 %, every cover point | `make coverage` |
| Proofs (`formal/properties.list`) | 14 of 14 pass; 13 unbounded, `one_in_flight` bounded at depth 40 | all pass | `make formal` |
| Mutants (deliberate test bugs, `dv/mutants/mutants.tsv`) | 26 killed, 4 proved equivalent by eqy, 1 waived as equivalent (M031), of 31 | every row killed or proved equivalent, at most two waived | `make mutants` |
| RTL size | 11,329 lines in 51 files, plus 3,239 lines of bound checkers | 16,000 to 20,000 (a guide) | |

The worst path of the design is the APB read multiplexer of the register
file, from `paddr` to the registered read data. Slack moved by up to about
150 ps between synthesis runs after unrelated edits.

## Known issues

Each line below is a missed target, a failing test, a check not in place, or a
weakness found by a test, a review or by reasoning.

- The climber misses the 97 % target in every cap-and-climb scenario (best
  94.2 %, worst 66.8 % of the optimum, with the best of the settings tried). With the reset STEP_MAX of 8 the first climb
  overshoots the cap by up to 31 %, so the target rows run with STEP_MAX 2,
  which keeps the cap but climbs slowly. Near the optimum the power gradient
  is about 175 counts per pair against several hundred of noise from the
  shared rail's voltage steps, and the rail term charges every cluster for
  them, so λ stays at its floor and clusters settle below the optimum. The
  eight `climb_opt_*` rows are known failures.
- `climb_opt_compute_hi` also runs 2.08 % over the cap on the fast window,
  against 2 %.
- `climb_r6_effic_knee` fails: with STEP_MAX 2, memory-bound clusters still
  stand at codes 162 to 186 after 60 epochs against a knee at 120 (with
  STEP_MAX 8 they swing by 32 codes). `climb_effic_target` passes with the
  same settings.
- `proxy_stale_ack_timeout` fails: with the compute telemetry stale and a
  rail raise never acknowledged, the true fast window is back under the cap
  after 3.02 fast windows (target 2). The limiter's ceiling starts from the
  highest grant (240) although the clusters are held at 150, so about 55 µs of
  falls pass before any cluster is cut. Starting the ceiling from the highest
  held code would shorten this, and is not specified or built.
- Coverage is not a CI target yet. One full run of `make coverage` took
  40.5 minutes with 6 jobs on a loaded machine (about 17 to 20 minutes is
  expected on 8 free cores), against the 10 minutes CI could spare. The
  target also fails as it stands: five cover points are never hit
  (`c_no_usable_entry`, `c_uncore_saturated`, `c_droop_with_bridge`,
  `c_pop_meets_write`, `c_trip_with_events`) and none of them is listed with
  a reason. `+RANDSTATE` rows run without a random initial state there.
- In the Verilator build, 12 droop and thermal rows (the droop-during-hop
  tests, `oc_throttle_merge`, `droop_reset_under_traffic`, `droop_random_1`
  to `_3`, `oc_before_trip`, the two trip tests and `therm_random_1`) report
  a throttle level of 1 where the droop model expects 0. The same rows pass in
  the simulator, and the cause has not been found. CI builds only `smoke` in
  Verilator.
- The log drops an event when its source's one-deep pending slot is still
  occupied, as specified, also while the FIFO has room. A burst from the
  thermal unit at reset can lose one event to a higher-priority source in the
  same cycles (seen once in `reset_mid_traffic`, LOG_DROP 1). The thermal unit
  sends every event it raises, but the log does not apply back-pressure.
- The register-access tests treat the status words of the droop, thermal,
  proxy, climber and log units, and STATUS, IRQ_STATUS, LAMBDA and CEILING, as
  volatile. Their values are checked by each unit's own tests against its
  model, not by the register model.
- Found by reading the RTL and not tested: a table write while the controller
  is disabled but still settling at the safe point could let a frequency
  increase be judged for two cycles against the old compute table, because
  the floor lookup's current flag checks only the code and the guard.
- `voltage_first` is proved on cluster 0 only, and `one_in_flight` only to
  depth 40, which does not reach a new code after an abandoned command or
  the drain time. The sequencer proofs hold the configuration and tables
  constant.
- Mutant M031 (proxy leakage grid end) is waived as equivalent; its eqy proof
  does not finish within the proof time limit.
- `make synth` passes with thin margins: u_regs at 27.9 ps and u_dvfs at
  41.3 ps. The sequencer's safe flag, which selects the grant of all eight
  clock channels, is copied four times in synthesis to meet 400 MHz.
- `make pnr` is not in place: no layout, routed timing or equivalence check
  of a routed netlist has been run, and no gate-level simulation from X.
- The enable census blocks of the three bound checkers repeat the same
  counting logic.
- The sequencer assumes, after an enable, that a clock generator's VCO code is
  unknown. A cluster whose table top is below 128 then settles one code below
  its grant (`grant_at_table_top_below_128`), by the rule of the
  specification, section 10.3.
- The RTL is about 11,300 lines, below the 16,000 to 20,000 the requirements
  expect as a guide.
