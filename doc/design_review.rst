..
   ===========================================================================
   design_review.rst : review findings, fixes and covering tests
   ===========================================================================

####################################
Lyrebird-PMC design review
####################################

1 Findings
==========

The plan was reviewed before design work by reviewers who had only the
requirements and the plan. Each finding below was shown with a failing case.
The fix is in the design and the specification. The last column names the test
that covers the finding.

.. list-table::
   :header-rows: 1
   :widths: 5 40 8 30 17

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - R1
     - The climber pulls its base code down to the grant, which includes its
       own − half, so the base loses δ every pair and drifts to the floor.
     - High
     - The base is pulled down only to the lowest of the limiter, thermal and
       overcurrent ceilings and FMAX.
     - ``climb_r1_no_drift``.
   * - R2
     - A phase test of T+·f− against T−·f+ differs by 2δ/f for a steady
       memory-bound cluster, so a threshold either discards every pair or
       misses real phase changes.
     - High
     - Band test of the throughput ratio between 1 and f_hi/f_lo, widened by
       a threshold, per cluster and pair to pair. A flagged cluster's pair is
       discarded and the rail term dropped for all.
     - ``climb_r2_steady_keeps_pairs``, ``climb_phase_before_mid``,
       ``climb_phase_at_mid``, ``climb_phase_after_mid``.
   * - R3
     - The regulator output sits below its setpoint by the load line, so a
       loaded cluster runs above the table frequency for the real voltage.
     - High
     - The commanded code is the table code plus LL_GUARD_C, sized for the
       current limit. Entries whose guarded code passes 255 are not used.
     - ``r3_max_current`` and the plant invariant checker in every top-level
       test.
   * - R4
     - Rail powers added in raw sample codes with different current steps,
       and a 16-bit sum that wraps at high load and releases the ceiling.
     - High
     - Per-rail gain into one power unit. Sums, limits and windows are 18-bit
       and saturating.
     - ``unequal_rail_gains_full_scale``.
   * - R5
     - The fast ceiling keeps falling while the lagging window is over the
       cap, so a 10% cap cut drives power 26% below the cap.
     - Medium
     - The ceiling falls only while both the window and the latest sample are
       above the limit less the margin, then holds while the window decays.
     - ``cap_step`` (undershoot reported).
   * - R6
     - Energy-efficiency mode following throughput per watt drives a
       memory-bound cluster far below its knee.
     - High
     - A cluster steps down only while its throughput elasticity is below κ.
     - ``climb_r6_effic_knee`` (a known failure, see the README).
   * - R7
     - A climb sized for 30 pairs plus filter lag, step shrink and a discarded
       first pair takes about 40 pairs, past the 60-epoch budget.
     - High
     - Climb across the range within 12 pairs, grow the step only while raw
       and filtered signs agree, keep 15 pairs for settling.
     - ``climb_r7_range``.
   * - R8
     - An urgent 0.5% trim hops to VCO/2, halving the cluster clock for a
       relock time.
     - Medium
     - Hop only for cuts to VCO/2 or below and on overcurrent or trip. A
       smaller urgent cut relocks with the throttle bridge until the
       acknowledge.
     - ``small_urgent_cut_bridge``, and at the pins ``r8_bridge_pins``.
   * - R9
     - After a retry, the retry's late acknowledge is taken for the next
       command, so clocks rise while the rail still slews.
     - High
     - Unanswered issues are counted per rail. A new code waits until all are
       answered or the drain time has passed. A timeout of the safe command is
       a final fault.
     - ``reg_r9_late_ack_then_raise``.
   * - R10
     - Reset during a relock: the old relock's acknowledge arrives after
       enable and is taken for the safe request, and the rail drops under a
       fast cluster.
     - High
     - A quiet period with acknowledges dropped on enable, then every cluster
       at the table top with an unknown VCO and every rail at code 0 until the
       safe point is acknowledged.
     - ``reset_mid_relock_enable_next_cycle``,
       ``reset_mid_regcmd_enable_next_cycle``.
   * - R11
     - One clock timeout leaves the sequencer busy forever and a safe-point
       entry never lowers the rails.
     - Medium
     - Busy is judged per cluster. A faulted cluster is left out, and the safe
       point lowers the rails as far as that cluster allows and reports
       partial.
     - ``clk_timeout_running``, ``clk_timeout_during_safe_entry``.
   * - R12
     - With stale telemetry and an unacknowledged raise, the proxy computes at
       the lower voltage and the limiter lets power pass the cap.
     - Medium
     - While stale, the proxy uses the higher of the acknowledged and the
       outstanding voltage code.
     - ``proxy_r12_outstanding_raise``, ``proxy_stale_ack_timeout``.
   * - R13
     - The step-up budget was taken from a lagging window: eight compute
       clusters climbing 80→204 in growing steps read 136 W on the fast window
       while drawing 234 W, so crossings to 220–232 passed and power reached
       about 300 W. Step costs from a filtered G_P that starts at zero
       underprice a 32-code step by 7–10 % of the cap.
     - High
     - The headroom is the smallest limit less its guard minus the higher of
       the latest µs total and the pair's mean. Each step is priced from the
       pair's raw power per code over the codes it moves, and a crossing from
       two proxy rail estimates.
     - ``climb_opt_*`` and ``climb_r13_*`` (fast window within 2 % of the
       cap, from code 80 and from code 64 with the largest step bound),
       ``climb_r7_range``.
   * - R14
     - Energy-efficiency crossings judged on the rail's throughput per watt
       alone park memory-bound clusters climbing from code 80 at the first
       entry top, a 32 % throughput loss, and carry them down through the
       knee from the top point.
     - High
     - In this mode elasticity decides first. Elastic clusters cross up within
       the budget and are never moved down by a crossing, and the − half
       parks at or above the knee.
     - ``climb_effic_target`` (high start), ``climb_effic_target_low``,
       ``climb_r6_effic_knee``.
   * - R15
     - Filter lag in cap-and-climb mode carried the memory-bound clusters of
       the mixed scenario on to code 170 with the compute clusters, holding
       those at 202 instead of 214, while λ stayed at its floor because the
       budget kept the windows under the guard band.
     - High
     - A cluster steps only when its raw and filtered directions agree, an
       inelastic cluster steps down toward its knee in both modes, and λ
       prices the watts (R17 to R22).
     - ``climb_opt_mixed_lo``, ``climb_opt_mixed_hi``, ``climb_opt_exchange``
       (a poorer cluster gives power to a better one).
   * - R16
     - A cluster held at 214 by a clock timeout kept the rail at entry 25
       while the bases needed entry 24, so no pair matched its rail code and
       every pair left every cluster out.
     - Medium
     - The pair's entry is taken from the highest of the base codes and the
       held codes of clusters with a clock fault.
     - ``climb_r16_fault_down``, ``climb_clock_fault``.
   * - R17
     - Eight equal compute clusters whose optimum lies inside an entry. With
       every ask refused λ rises toward the clusters' own ratio, but a
       crossing down that weighs the rail step on every cluster passes near
       λ = 3.9, so the rail cycles between two entries every 6 to 8 pairs.
     - High
     - A crossing down moves the top entry only when every cluster in it
       steps down by its own verdict and λ prices the saving above the lost
       throughput. A step-up that the budget cuts, or a held crossing, does
       not double the step size.
     - ``climb_r17_inside_entry`` (no rail command in the last 15 pairs and
       99.43 %, but a known failure on λ's spread since R21: the crossing
       that can never fit asks nothing, λ stays near its floor until the
       power creeps over the budget level, and it then ramps from 0 to 142
       in the last 15 pairs against a band of 62), ``climb_unit_cross_edge``.
   * - R18
     - The exchange scenario with the current limit binding and the power cap
       loose. The budget refused nothing on the current, λ sat at its floor,
       and crossings were taken on any transient current headroom.
     - High
     - The headroom is the smaller of a power term and a current term, both
       from present values. The current term is left out while compute
       telemetry is stale.
     - ``climb_r18_current_limit``, ``climb_unit_current_term``.
   * - R19
     - After a cap cut from 245 to 196 W the lagging fast window fed λ about
       215 W·epochs of excess, so step-downs doubled each pair and the bases
       ended 60 to 126 codes below the new optimum.
     - High
     - λ is moved by the climber's asks less its headroom, formed from the
       present power and current. No window value enters it. The ceiling
       remains the fast backstop.
     - ``climb_cap_step_compute``, ``climb_cap_step_hetero``,
       ``climb_r19_cap_cut`` and ``climb_r19_thermal`` (known failures: no
       base ends below the new optimum, but λ relays about its settled value
       by more than the tests' band for 8 and 19 pairs).
   * - R20
     - λ wound up to its clamp in energy-efficiency, thermal-only or fixed
       mode over the cap, so on a change to cap-and-climb the bases collapsed
       for 5 to 6 pairs.
     - Medium
     - λ follows LAMBDA_MIN while the climber does not run, so it enters
       every climbing mode at its floor. An energy-efficiency crossing asks
       nothing.
     - ``climb_r20_from_effic``, ``climb_r20_from_thermal``,
       ``climb_r20_from_fixed``, ``lambda_idle_floor``,
       ``lambda_price_strobe``, ``climb_lambda_clamp``.
   * - R21
     - A crossing that can never fit (six clusters parked at an entry top,
       two poorer ones at code 60 with floor 40) keeps λ at its price and
       sends the poorer two to their floors for nothing.
     - Medium
     - A crossing up that passed its λ test asks only while the headroom
       plus what the poorer clusters could free down to F_LO covers its
       smallest cost, the rail step plus the step of its best member
       (section 14.6.2 of the interface specification, with R23 and R25).
       Otherwise it is refused and parked and asks nothing.
     - ``climb_r21_never_fits`` (99.47 %, the poorer clusters within one
       step of the optimum in every one of the last four pairs).
   * - R22
     - A knee floor lowered on an elasticity verdict falls every pair at an
       unchanged knee, because a pair at the floor always finds elasticity
       below κ.
     - Low
     - The throughput at the floor code is kept with the floor, and the
       floor is lowered by δ only while ``(K − δ)·T_set ≥ K·T_now``
       (section 14.5.4 of the interface specification gives the bound on
       pairs).
     - ``climb_r22_falling_knee``, ``climb_r22_falling_knee_fast`` (two
       codes a pair), ``climb_r22_falling_knee_steep`` (five codes a pair, a
       known failure beyond the bound the specification gives).
   * - R23
     - Exchange scenario with R21's rule: every cluster, the poorer ones
       included, sits parked at the entry top asking up at a low λ, so none
       has a down verdict, the crossing stops asking and λ never rises past
       the poorer clusters' ratio.
     - High
     - A poorer cluster is any kept, elastic cluster other than the best
       member, members included, whose G_T/G_P lies below the crossing's
       gain per watt by more than the dead band. Two further faults were
       found in the build and fixed in the specification. The per-code gain
       of a member parked at the entry top used the filtered G_T over this
       pair's gap, which alternates with HALF_DELTA, so the poorer set
       flipped from pair to pair (exchange 95.92 %). It now uses the raw
       g_T. After a change from thermal-only mode the rail step dominated
       the crossing's cost, no cluster counted as poorer and λ never reached
       the poorer pair's ratio (``climb_r20_from_thermal`` 91.54 %). Every
       cluster that steps up now adds the codes it would gain in the next
       entry to the crossing's gain and cost. At the exchange scenario's
       second LFSR seed a 2 % rise of one pair's raw crossing price took both
       poorer clusters out of the set for one pair, the crossing asked
       nothing and λ fell by the unused headroom at full rate (95.26 %). A
       taken crossing now keeps its poorer set for the next pair's fit.
     - ``climb_opt_exchange`` (99.46 %, 99.32 % and 98.85 % at the three
       seeds), ``climb_r21_never_fits``, ``climb_r20_from_thermal``
       (97.68 %).
   * - R24
     - λ relays after a 20 % cap cut, because the asks arrive as whole step
       costs and the error alternates between one step's cost and the unused
       headroom.
     - High
     - λ's shift grows by one on each sign change of the error and falls
       back while the sign repeats, within LAMBDA_SPAN (section 9.3). With
       eight clusters asking together the error exceeds the largest single
       ask, and a pair that asks nothing has a largest ask of 0, so the shift
       returns to full rate in most pairs of the cases below. A strobe after
       the limiter's ceiling was active never lowers λ, because the headroom
       then measures the ceiling's cut, not the climber's choice.
     - ``climb_r19_cap_cut`` (known failure: 12 pair-clusters below the new
       optimum, λ outside its band for 10 pairs, 99.12 %).
   * - R25
     - R21 with one entry-top cluster replaced by a memory-bound cluster at
       its knee: its ratio counts it poorer, so λ climbs for power it can
       never free.
     - High
     - Only clusters at or above κ whose ratio lies below the crossing's
       gain per watt by more than the dead band count.
     - ``climb_r25_knee_member`` (known failure: the poorer pair reaches its
       optimum only by pair 28, 8 pair-clusters away, 93.83 %).
   * - R26
     - One pair carries λ across its range: the unhalved asks of grown steps
       meeting the cap, or the unused headroom after a 20 % cap raise, move λ
       past every cluster's ratio at once.
     - High
     - Each pair's move of λ is limited to LAMBDA_MOVE (128).
     - ``climb_r26_grown_steps`` (no base more than one step below the
       optimum) and ``climb_r26_cap_raise`` (99.43 %, no crossing above the
       new optimum's entry).
   * - R27
     - After a settled relay the shift returns slowly, and a pair that leaves
       every cluster out opens the response with a false sign change.
     - Medium
     - The shift returns to its programmed value on a commit, while λ is
       held and when the error exceeds the largest single ask, and a pair
       that keeps no cluster raises no strobe.
     - ``climb_r27_settled_steps`` (known failure: λ outside its band for
       15 pairs after the cut and 12 after the raise).
   * - R28
     - With the current limit binding, the current term has no guard band
       and a crossing's cost is charged in power against a current headroom,
       so crossings that the current-limited optimum takes are refused.
     - Medium
     - The current term subtracts IGUARD. The fit of a crossing up also
       needs the room under the current limit at the target entry's voltage
       (H_X) plus the poorer clusters' freeable power to cover its smallest
       cost. As specified that side never refuses alone, because H already
       holds the current term at the present voltage and H_X is at least that
       term. A power side without the current term is not built.
     - ``climb_r28_current_entry`` (99.39 %), ``climb_r18_current_limit``
       (99.40 %), ``climb_unit_cross_current`` (known failure, unreachable
       as specified).

2 Second review
===============

A second reading of the plan found the cases below. Each was worked through
against the specification. The fix is in the specification and in the design
from its first version.

.. list-table::
   :header-rows: 1
   :widths: 5 40 8 30 17

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - S1
     - After a retry with one issue never answered, the rule for a new code
       either never allows one (the rail freezes, even for the safe point) or,
       read loosely, takes the retried command's late acknowledge for the next
       code.
     - High
     - A drain timer per rail, reloaded at every issue and acknowledge. A new
       code is sent only when every issue is answered or the drain time has
       passed. The drain time must exceed the latest possible acknowledge.
     - ``reg_retry_one_ack_lost``.
   * - S2
     - In fixed mode a slow-window limit below the fixed point's power is
       never enforced, because λ only steers the climber and the ceiling
       watched the fast window alone.
     - High
     - The ceiling watches all three windows and the current, each with its
       own limit and guard band, and releases only when none is over.
     - ``mid_slow_limits_fixed``.
   * - S3
     - After a large cap cut the ceiling stops falling once the sample is
       below the limit less the guard band, and the lagging fast window then
       takes about three time constants to cross the cap.
     - Medium
     - The ceiling falls until the sample is below the limit by the larger of
       the guard band and a quarter of the window's overshoot. With an
       immediate response the window then crosses the limit after
       ln 5 ≈ 1.6 time constants.
     - ``cap_step``.
   * - S4
     - A divider hop from a VCO code with shifted-out bits set runs the
       cluster above its recorded code, so the rail is lowered under it.
     - High
     - The sequencer counts a hopped cluster at ceil(VCO / 2^k) in every V/F
       check and in the rail target, and at the code plus one while the VCO
       code is unknown and the code is below 128.
     - ``hop_inexact_vco``.

3 RTL review
============

The RTL of the sequencer, arbiter, register file, telemetry, limiter and
timebase was read against the specification, and each fault below was shown
with a directed simulation before it was fixed. The last column names the
regression test that now holds it.

.. list-table::
   :header-rows: 1

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - D1
     - With the VCO code unknown, a grant exactly at a table entry below 128
       was never reached: its effective code is one above, and the rail target
       covered only the grant.
     - High
     - The sequencer publishes each channel's wanted code and the arbiter
       covers it. At the table top the channel aims one code lower.
     - ``grant_on_entry_unknown_vco``, ``grant_at_table_top_below_128``,
       ``hop_odd_vco_then_raise``
   * - D2
     - A re-enable set a faulted, idle cluster to the table top, and the
       compute rail was raised to the top entry for it.
     - High
     - A cluster with a clock fault keeps its codes at an enable.
     - ``reenable_keeps_faulted_cluster``
   * - D3
     - The specification ignored every acknowledge in the quiet period, but a
       faulted channel whose own request is still high must take its own, or
       the quiet period never ends.
     - Medium
     - The exception is specified, and other acknowledges stay ignored.
     - ``quiet_period_faulted_ack``
   * - D4
     - A limiter channel's overshoot survived a disable, so after a re-enable
       the ceiling fell on a stale margin.
     - High
     - Overshoots are cleared while disabled.
     - ``limit_overshoot_cleared_on_disable``
   * - D5
     - λ at a commit's epoch tick used the new LAMBDA_SHIFT and range.
     - High
     - The settings are taken with the error term. Since λ moves at the
       climber's price strobe, they are those active in the strobe cycle.
     - ``lambda_price_strobe``
   * - D6
     - A SHIFT lowered by a commit mid-interval averaged samples of the old
       interval and the window jumped above every sample.
     - Low
     - A commit restarts every window's count and sum.
     - ``window_restart_on_commit``
   * - D7
     - Below about 16 cycles per µs, µs ticks found the telemetry and
       limiter sequences busy and were dropped.
     - Low
     - CYCLES_PER_US below 20 acts as 20.
     - ``cycles_per_us_floor``
   * - D8
     - The ceiling fell every µs for the 5 µs a cut takes to reach the
       sample, and steady power sat 14.5 % under the cap.
     - Medium
     - CEIL_CFG.FALL_US spaces the falls. The tests use 5 µs, and the mean
       is 2.5 % under the cap.
     - ``cap_steady``, ``cap_step``, ``workload_step``
   * - D9
     - An enable with every guarded compute code above 255 passed the enable
       check. The start-up counted the clusters at a table top of 0, from
       which no increase fits, so it never reached RUNNING.
     - High
     - The enable check also tests that compute entry 0 is usable under the
       active LL_GUARD_C, and TABLE_ERR_INFO bit 5 reports it. With no usable
       entry the table top is the ``fcode`` of entry 0.
     - ``enable_no_usable_entry``, ``enable_first_entry_only``
   * - D10
     - A guard committed while enabled that left no usable entry was not
       reported. The clusters settled one code below SAFE.FCODE while
       running, and a start-up that met such a commit in its quiet period
       never reached RUNNING.
     - Medium
     - A commit made while enabled repeats the usable-entry test, writes
       TABLE_ERR_INFO bit 5 and sets IRQ_STATUS.TABLE_ERR. The controller
       stays enabled at the safe grants and compute code 255 until a commit
       restores the guard. The log records the commit event and then a
       table-error event with data 0x0020.
     - ``guard_commit_no_usable_entry``,
       ``guard_commit_no_usable_entry_event``
   * - D11
     - A DRAIN shortened by a commit while a command was unanswered was taken
       up at the command's abandonment, because the abandonment reloaded the
       drain timer. The safe point's lowering went out about 1,000 cycles
       after the last retry timed out, under the new DRAIN, instead of a full
       drain time of the old one after it.
     - Medium
     - The drain timer is loaded only at an issue or acknowledge and holds
       while a command is in flight, so a commit takes effect at the next
       issue or acknowledge.
     - ``drain_commit_unanswered``, ``one_in_flight``

4 Review of the unit designs
============================

The specifications of the droop response, thermal unit, proxy, climber and log
were read against the requirements before and while their RTL was written,
and the models and tests written from them found the faults below. Each was
shown with a failing case. The fix is in the specification and the design.

.. list-table::
   :header-rows: 1

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - U1
     - Every sensor is stale after reset, so every monitored zone entered
       throttling at THERM_FLOOR and released only by rising STEP_CODES every
       STEP_US µs, about 3.8 ms at the reset values. Every cluster ran near the
       floor for that time after each reset.
     - High
     - A stale hold. A zone held at the floor for staleness releases at once
       when a fresh sensor shows it is not hot, and otherwise goes on falling
       from the floor.
     - ``therm_zone_stale``, and every sequencing test after reset.
   * - U2
     - The sequencer applies SAFE.FCODE itself on a trip, three cycles before
       the arbiter's hop flag for the trip reaches it, so the trip's safe point
       relocked instead of hopping.
     - Medium
     - The sequencer takes the trip as hop permission for every channel at
       once.
     - ``trip_oc_same_cycle``, ``trip_before_oc``.
   * - U3
     - A FAULT_CLEAR whose write ended at the edge that raised a clock fault
       reached the sequencer one cycle later and cleared that new fault.
     - Medium
     - The clear reaches the units in the write's own access cycle, so it acts
       at the same edge and a fault raised there stays.
     - ``fault_clear_meets_clock_fault``.
   * - U4
     - Under the cap the limiter ceiling hid the climber's ± perturbation, the
       rail term then carried the ceiling's own moves, and the power gradient
       turned negative. The rule said up at every pair, the step stayed at its
       largest because a pull-down was not a flip, and the fast window ran up
       to 9.7 % over the cap.
     - High
     - A cluster whose grant differs from its request at the settle point is
       left out, a pull-down resets the step history, and no cluster steps up
       while the ceiling is active or either headroom is negative.
     - ``climb_opt_*``. The cap and throughput targets are still missed (see
       the README).
   * - U5
     - In energy-efficiency mode a step down from above the knee could land
       both halves below it. The elasticity rule then blocked every further
       step down but nothing brought the cluster back, so it stayed below the
       knee at a throughput loss of 8 to 10 %.
     - High
     - When the elasticity is not below κ, both directions become up, so the
       cluster climbs back and the flip halves its step. KAPPA resets to 4.
     - ``climb_effic_target``, ``climb_r6_effic_knee``.
   * - U6
     - A commit pulse in the cycle of the pair tick that ends a pair was taken
       as a commit inside the pair, so the ended pair lost every measured
       cluster with no discard counted. The register file raises the pulse one
       cycle later, where the climber was right, so only a unit-level stimulus
       reached it.
     - Medium
     - A commit pulse in the pair-tick cycle or the cycle after it counts as a
       commit at the end of the pair.
     - ``climb_unit_commit_at_end``, ``climb_unit_random`` seed 4.

   * - U7
     - A burst of thermal events after reset met events of lower-numbered
       sources in the same cycles. The collector served the lowest source
       first, so the thermal slot was still full when the next thermal event
       came, and that event was lost with the FIFO nearly empty (LOG_DROP 1 in
       ``reset_mid_traffic``).
     - Medium
     - A queue of four events per source, served in turn, and a ready to the
       thermal, droop and sequencer units, which hold an event that is not
       taken. Only a full queue drops, which for those three units needs a
       full FIFO.
     - ``reset_mid_traffic``, ``log_events_all_units``.
   * - U8
     - Found by reading the RTL. A table write while the controller is
       disabled but still settling at the safe point left the pipelined
       floor lookup of the old table current for two cycles, because its
       current flag compared only the code and the guard. A cluster could
       then rise on a table entry that the write had just removed.
     - Medium
     - A table write restarts the floor, target and table-top lookups, so
       no increase or compute lowering is decided in the two cycles after
       it.
     - ``table_write_while_stopping``, which fails without the fix.

5 Reset review
==============

The reset behaviour of the units was checked against the rule that no port
accepts a transfer while the logic behind it is in reset, with resets of one
to three cycles placed in live traffic. Each fault below was shown with a
failing case before it was fixed, except where the row says otherwise.

.. list-table::
   :header-rows: 1

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - Z1
     - Found by reading the RTL, and shown by the ``drop_rule`` and
       ``ready_in_reset`` proofs on the old collector. The event collector's
       ready to the thermal, droop and sequencer units came straight from a
       register that reset clears only at the end of the first reset cycle.
       In that cycle a unit with an event saw the event taken while the log
       was in reset. Both sides are cleared at the same edge, so nothing was
       lost that the reset would not clear anyway, but the ready broke the
       reset rule.
     - Low
     - The ready is gated by ``rst_n`` within the cycle, as ``pready`` is.
       The bound checker and the log tests check it in every reset cycle,
       and the collector proof takes resets at any cycle.
     - ``ready_in_reset`` and ``drop_rule`` proofs, ``log_reset_traffic``,
       ``telem_reset_lengths``.
   * - Z2
     - In the simulator, after a reset of one or two cycles, the telemetry
       checker reported ``a_median_on_sample`` and ``a_stale_on_tick`` on a
       correct design, and ``a_oc_one_flop`` after any length with the alert
       pin high in the last two reset cycles. The disable condition reads
       ``rst_n`` after the edge that releases reset, so the attempt at that
       edge ran, and its ``$past`` compared the reset values with values from
       before or inside the reset. The collector's ready rule failed the same
       way after a one-cycle reset once the ready was gated.
     - Low
     - The checks that look back one cycle apply only where the previous edge
       was out of reset, and the ready rule only in cycles out of reset. The
       rail-estimate test resets for two to eight cycles again.
     - ``telem_reset_lengths``, ``proxy_rail_estimates``.
   * - Z3
     - Found by reading the thermal checker and not shown by a run before the
       fix. After a one-cycle reset its
       checks that look one cycle ahead (``a_trip_held``, ``a_trip_raised``,
       ``a_valid_fresh`` and ``a_cfg_steady``) started in the reset cycle
       and saw the values that the reset edge clears, for example a latched
       trip or a sensor sampled in the reset cycle.
     - Low
     - Those checks start only in a cycle with ``rst_n`` high.
     - ``therm_reset_one_cycle``, a one-cycle reset with the trip latched
       and every sensor sampled hot in the reset cycle.
   * - Z4
     - ``therm_random_1`` met its cycle watchdog in Verilator, both from a
       random start and from zeros, with no mismatch against the thermal
       model. Verilator drew other random settings than the simulator (a step
       interval of 0, steps of 6 codes, a hysteresis of 8 and a sensor
       staleness of 2 µs against the plant's 4 µs sensor period). The test
       committed them before it waited for a settled controller, and under
       them the controller was never idle for the 2000 cycles the wait asks
       for. The random start was not the cause.
     - Low
     - The test enables the controller under settings that settle and then
       commits the random ones.
     - ``therm_random_1``, ``therm_random_2``, in both simulators.
   * - Z5
     - After a reset of one or two cycles with every unit busy, the bound
       checkers reported ``a_stretch_bound``, ``a_req_holds_for_ack``,
       ``a_pairs_at_pair_end`` and ``a_discards_at_pair_end`` on a correct
       design. The attempt at the edge that releases reset still ran, and
       looked ahead into the values the reset clears or back across the
       reset. Reading the droop, sequencer, limiter, proxy, climber, log,
       timebase and arbiter checkers found the same shape in further checks
       that no run had shown.
     - Low
     - Look-ahead checks start only in a cycle with ``rst_n`` high, and
       look-back checks need one edge out of reset (three for
       ``a_est_answers_request``). The timebase checker takes its references
       in the first cycle out of reset, and the sequencer checker's copy of
       DRAIN is reset. The arbiter checker already counted its edges out of
       reset and was left unchanged.
     - ``reset_mid_traffic_1cyc``, ``_2cyc`` and ``_3cyc`` at three seeds
       each in the simulator, and the first two seeds in Verilator. Each
       resets with the climber mid-pair, the sequencer mid-transition, the
       proxy mid-round and the log in its update window, and reads ID in
       the first cycle after reset.

6 Expectations changed with the price of a watt
===============================================

The tests below expected more than the specification of the revised climber
gives. The specification decides, and each test now checks what the model
predicts pair by pair.

.. list-table::
   :header-rows: 1
   :widths: 25 35 40

   * - Test
     - Former expectation
     - Reason for the change
   * - ``climb_unit_cross_edge``
     - A crossing down is tested while the budget cut a step-up in the last
       computation, and is not tested when nothing can spend the saving.
     - The crossing down now needs every cluster of the top entry to step
       down by its own verdict, so the stimulus turns the top clusters
       memory-bound to reach the decision's edge.
   * - ``climb_unit_tied_top``
     - λ = 2500 refuses a crossing while the clusters still ask up.
     - A crossing now credits its members with the codes of the entry it
       opens, so the refusal is reached with a rail change three times the
       estimate at λ = 600.
   * - ``climb_crossing_refused``
     - No pair in the last 8 runs above the optimum's entry.
     - The first climb meets no price (λ at its floor with headroom to
       spare) and crosses into entry 24. The rule of R17 keeps the rail there
       while the top clusters sit in their dead band, which the specification
       accepts to avoid cycling. The test now requires a refusal at the
       entry top in the last 8 pairs, no pair above the entry it refused
       from, and 97 % of the optimum.
   * - ``climb_unit_budget_refuse``
     - Eight equal clusters whose crossings the budget levels cut.
     - With the fit of section 14.6.2 a crossing that no poorer cluster can
       make room for is refused before the levels, so equal clusters never
       reach them. The stimulus now has four cheap and four poorer clusters,
       and the row still requires a crossing refused for the budget.
   * - ``climb_r16_fault_down``
     - Every one of the seven healthy clusters has a different base code
       after eight pairs.
     - A cluster in the dead band takes no step, and one can step down and
       back within the eight pairs. The test now requires the seven clusters
       to be measured in 6 of the 8 pairs and to step in exactly the pairs
       in which the model steps them.

7 Mode changes and the VCO state
================================

The findings below came from runs at the ports and from the regression. Each
changes the specification.

.. list-table::
   :header-rows: 1
   :widths: 5 40 8 30 17

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - M1
     - Thirty epochs of thermal-only mode on the compute draw of the reference
       plant, 38 % over its cap, then cap-and-climb. The ceiling, evaluated
       although no grant used it, had fallen to CEIL_FLOOR, every cluster
       started under it at 16, and the pair ending by epoch 60 reached
       79.3 % of the optimum.
     - High
     - The ceiling is inactive in thermal-only mode, its overshoots are
       cleared there, and a commit of thermal-only mode releases it
       (section 9.4 of the interface specification).
     - ``thermal_only_ceiling_idle``, ``thermal_only_commit_releases``,
       ``climb_draw_compute_from_thermal``,
       ``climb_draw_hetero_from_thermal``.
   * - M2
     - A cluster whose VCO code was pinned below 128 dipped one code and back
       while at rest, in cap-and-climb mode too, so clusters moved inside the
       first pairs of a climb from low codes.
     - Medium
     - From a pinned code p every request that is neither a shift of p nor
       shifts to p is an exact relock, so the climber's first move makes the
       VCO code known, and only fixed and thermal-only modes dip (section
       10.3).
     - ``port_pinned_exact_relock``, ``port_pinned_double_half``,
       ``port_climb_low_no_dip``, ``dvfs_pinned_relock``.
   * - M3
     - With M2's rule, a start-up under a guard that leaves no usable entry
       pinned the clusters at SAFE.FCODE − 1 and then wanted SAFE.FCODE, an
       exact relock and an increase that is never allowed, so STATUS.RUNNING
       was never set.
     - Low
     - While no compute entry is usable a cluster resting below its goal
       counts as safe (section 10.5).
     - ``guard_commit_no_usable_entry``, ``dvfs_startup_no_usable``.
   * - M4
     - With M1, the exchange scenario entered cap-and-climb from
       thermal-only mode at the table top. The ceiling cut every cluster and
       then held them at about 154, each + half clipped and every cluster
       left out of its pair, with λ at 0 and nothing asked, for about six
       pairs (94.31 % at epoch 60).
     - Medium
     - While the limiter ceiling is active and λ is at LAMBDA_MIN, the
       climber's pull-down ceiling is the limiter ceiling less δ (section
       14.2). Applied at every λ it failed seven other rows.
     - ``climb_r20_from_thermal``, ``climb_unit_stale_estimates``.
   * - M5
     - Steady workloads under a binding cap in cap-and-climb mode (the
       reference plant's random draw 12, the compute draw after a cap raise
       at six LFSR seeds, a compute draw on a wider table from fixed mode).
       Every cluster asked a step that the headroom could not take, λ rose
       for 15 to 25 pairs, and once it passed the poorest cluster's ratio
       that cluster stepped down with doubling steps to F_LO while the power
       it freed stayed unused and λ fell only a fraction of its error a pair
       (94.1 to 96.4 % in pairs after epoch 60).
     - High
     - A price step down is not taken, and its step size is halved, when no
       crossing up passed its λ test and the headroom left after the asks
       covers one δ step of the cluster (section 14.7.7). Without the
       crossing exemption the exchange scenario fell to 94.9 %.
     - ``climb_unit_limited_step*``, ``climb_draw_random12``,
       ``climb_draw_compute_cap_raise*``, ``climb_draw_compute_wide_fixed80``.
