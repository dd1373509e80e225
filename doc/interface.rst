..
   ===========================================================================
   interface.rst : ports, registers and behaviour of lyr_pmc
   ===========================================================================

##########################################
Lyrebird-PMC interface specification
##########################################

1 Design
========

Lyrebird-PMC (top module ``lyr_pmc``) controls the clocks and supply rails of
eight compute clusters that share one compute rail, and the voltage of an
uncore rail. It runs on one clock, ``clk``, at 400 MHz, with one synchronous
active-low reset, ``rst_n``. Every input is synchronous to ``clk``. Firmware
sets policy, limits and tables over APB4. The controller measures rail power,
limits it over three windows, arbitrates the frequency requests of its units
and sequences every voltage and frequency transition against the regulators
and the clock generators.

This document defines what is seen at the ports and in the registers. It is
the reference for verification. Where two requests can meet on one register
or resource, the outcome is stated.

1.1 Units
---------

The table below lists the units. The UNITS register shows which units are
present, and this build has all of them.

======================  ==================================================
Unit                    Function
======================  ==================================================
``lyr_regs``            APB4 register file, shadow and active copies,
                        tables, interrupt status
``lyr_timebase``        Microsecond tick, epoch tick, pair phase,
                        timestamp
``lyr_telem``           Rail sample ingest, median of three, rail power,
                        staleness, overcurrent fast path
``lyr_limit``           Three power windows, current filter, headroom,
                        λ, frequency ceiling
``lyr_arb``             Minimum over frequency requests, rail targets
``lyr_dvfs``            Rail and clock transition sequencing
``lyr_droop``           Droop detection, stretch and throttle
``lyr_proxy``           Activity-based power estimate
``lyr_climb``           Perturbation climber
``lyr_therm``           Thermal zones, throttling, trip
``lyr_log``             Residency, energy, event FIFO
======================  ==================================================

1.2 Number formats
------------------

Values crossing unit boundaries use the formats below.

==========================  ==================================================
Quantity                    Format
==========================  ==================================================
Frequency code              8-bit unsigned, linear in frequency, 0 invalid
Voltage code                8-bit unsigned, monotone in volts
V/F table entry             ``{vcode[7:0], fcode[7:0]}``, 32 entries per rail
Rail sample                 12-bit voltage code, 12-bit current code
Rail power                  16-bit unsigned, common power unit
Power sum, limit, window    18-bit unsigned, common power unit, saturating
Temperature                 10-bit sensor code, monotone
Time                        µs ticks of the timebase
==========================  ==================================================

Entry *i* of a V/F table allows clusters up to ``fcode(i)`` once the rail,
under load, is at or above ``vcode(i)``. A table is legal when both fields are
non-decreasing from entry 0 to entry 31.

2 Ports
=======

All ports are synchronous to ``clk``. Multi-element ports are packed arrays
with element 0 in the least significant position (cluster *c* of
``freq_code`` is ``freq_code[c]``, bits ``[8c+7:8c]``).

2.1 Clock, reset and APB
------------------------

The table below lists the clock, reset and APB4 ports.

===============  =====  ======  =================================================
Port             Dir    Width   Description
===============  =====  ======  =================================================
``clk``          in     1       Controller clock, 400 MHz
``rst_n``        in     1       Synchronous reset, active low
``psel``         in     1       APB select
``penable``      in     1       APB enable
``pwrite``       in     1       APB write
``paddr``        in     16      APB byte address, bits [1:0] ignored
``pwdata``       in     32      APB write data
``pstrb``        in     4       APB write strobes
``pprot``        in     3       APB protection, not checked
``prdata``       out    32      APB read data
``pready``       out    1       APB ready
``pslverr``      out    1       APB error
``irq``          out    1       Interrupt, level, active high
===============  =====  ======  =================================================

2.2 Cluster ports
-----------------

The table below lists the ports of the eight clusters (index *c*, 0 to 7).

======================  =====  ============  ===========================================
Port                    Dir    Width         Description
======================  =====  ============  ===========================================
``tmargin``             in     8 × 6         Timing-margin sensor code, every cycle
``act_valid``           in     8             Activity counts valid, one cycle
``act_count``           in     8 × 16 × 16   Sixteen activity counts per cluster
``work_count``          in     8 × 32        Retired MAC operations, wraps
``stretch_req``         out    8             Clock-stretch request
``throttle_level``      out    8 × 3         Issue-throttle level
``freq_code``           out    8 × 8         Requested frequency code
``freq_req``            out    8             Frequency request
``freq_ack``            in     8             Frequency acknowledge
======================  =====  ============  ===========================================

2.3 Rail ports
--------------

The table below lists the ports of the two rails (index *r*: 0 compute,
1 uncore).

=================  =====  ======  ===========================================
Port               Dir    Width   Description
=================  =====  ======  ===========================================
``rail_v``         in     2 × 12  Voltage sample
``rail_i``         in     2 × 12  Current sample
``rail_valid``     in     2       Sample valid, one cycle, about 1 MS/s
``oc_alert``       in     2       Overcurrent alert, level
``reg_cmd_valid``  out    2       Regulator command, one cycle
``reg_vcode``      out    2 × 8   Commanded voltage code
``reg_slew``       out    2 × 4   Commanded slew code
``reg_ack``        in     2       Regulator acknowledge, one cycle
=================  =====  ======  ===========================================

2.4 Thermal and shutdown ports
------------------------------

The table below lists the remaining ports.

======================  =====  ========  ========================================
Port                    Dir    Width     Description
======================  =====  ========  ========================================
``therm_code``          in     16 × 10   Thermal sensor code
``therm_valid``         in     16        Sensor code valid, one cycle
``emergency_shutdown``  out    1         Thermal trip, held until reset
======================  =====  ========  ========================================

3 Handshakes
============

3.1 APB
-------

The slave follows APB4. A transfer to a flop register completes with no wait
state: ``pready`` is high in the first access cycle. The one exception is a
write of CTRL, which may wait while the register file holds events for the
log (section 5.3). Read data and the error response of such a transfer are
taken in the setup cycle (``psel`` high, ``penable`` low) and presented in
the access cycle. A read therefore returns the register value of the setup
cycle. A counter that increments in the setup cycle or later is read without
that increment.

A write takes effect at the clock edge that ends the access phase. Byte lanes
whose ``pstrb`` bit is low are left unchanged, also for write-one-to-clear and
write-one-to-set fields. ``pprot`` is not checked. Reads and writes of
reserved bits read 0 and are ignored.

Reads of the log windows (section 5.6) may insert up to 8 wait states. A
read the log has not answered after 8 wait states completes with ``pslverr``
and read data 0. Writes to the log windows complete with ``pslverr`` and no
wait state.

A transfer completes with ``pslverr`` high and changes no state when it:

- addresses no register (section 5.1),
- writes a read-only register,
- writes a table register while CTRL.EN is set or an enable check is pending.

``pready`` is low while ``rst_n`` is low. A transfer whose access phase is
already under way in the first cycle after reset is taken in that cycle and
completes one cycle later, with one wait state.

3.2 Regulator command
---------------------

A command is one cycle of ``reg_cmd_valid[r]`` with ``reg_vcode[r]`` and
``reg_slew[r]`` valid in that cycle. The regulator answers each command with
one cycle of ``reg_ack[r]`` once its output has settled at the code. Answers
carry no tag and come in command order. The controller has at most one
distinct code in flight per rail (section 10.2). ``reg_vcode`` and
``reg_slew`` hold their last values between commands.

3.3 Clock request
-----------------

The clock handshake is four-phase. The controller raises ``freq_req[c]`` with
``freq_code[c]`` valid and holds the code stable while ``freq_req[c]`` is high.
The clock generator raises ``freq_ack[c]`` when the cluster runs at the new
frequency. The controller lowers ``freq_req[c]`` in the cycle after it sees
``freq_ack[c]`` high, and the generator lowers ``freq_ack[c]`` after that. A
new request waits until ``freq_ack[c]`` is low. ``freq_code[c]`` holds its last
value between requests and resets to the reset value of SAFE.FCODE.

The generator reaches a code by a divider hop when the code equals its VCO code
shifted right by 0 to 3 (smallest shift first), and by a relock otherwise. After
a hop by *k* the cluster runs at exactly VCO/2\ :sup:`k`, which is above the
requested code when a shifted-out bit is set. A relock sets the VCO code to the
requested code. Until the relock completes, the cluster keeps its old
frequency.

3.4 Samples and sensors
-----------------------

``rail_v[r]`` and ``rail_i[r]`` are taken in each cycle with ``rail_valid[r]``
high. ``act_count[c]`` is taken in each cycle with ``act_valid[c]`` high.
``therm_code[s]`` is taken in each cycle with ``therm_valid[s]`` high.
``tmargin``, ``work_count`` and ``oc_alert`` are sampled every cycle.

4 Reset and enable
==================

The block is one reset domain. While ``rst_n`` is low no port accepts a
transfer: ``pready`` is low and ``freq_ack``, ``reg_ack``, samples, activity
and sensor valids are ignored. Outputs are idle in every cycle with ``rst_n``
low, the first included: no stretch, throttle 0, ``freq_req`` low,
``freq_code`` at the SAFE.FCODE reset value, no regulator command, ``irq`` and
``emergency_shutdown`` low. The reset is synchronous, so in the first reset
cycle the flops behind these ports still hold their power-up state. Each of
the ports is therefore gated by ``rst_n`` after its flop, as ``pready`` is
(section 3.1), and ``pslverr`` is gated with ``pready``. ``reg_vcode``,
``reg_slew`` and ``prdata`` are not gated, because they carry no meaning
without ``reg_cmd_valid`` or ``pready``.

Every register takes its reset value. After reset the controller is disabled
and commands nothing, and both rails are stale (section 8.2).

Firmware enables the controller by writing CTRL.EN = 1 (section 5.3). The
sequencer then waits a quiet period, brings every cluster and rail to the safe
point and starts following the arbiter (section 10.5). STATUS.RUNNING is set
once the safe point has been acknowledged. Writing CTRL.EN = 0 returns the
controller to the safe point and holds it there.

5 Registers
===========

5.1 Map
-------

The register file occupies 4 KiB. Registers are 32 bits wide at word
addresses. Each register has one of the access types below.

======  ==================================================================
Type    Meaning
======  ==================================================================
RO      Read only. A write completes with ``pslverr``.
RW      Read and write, acts on the write.
SH      Shadowed: read and write the shadow copy. The active copy is read at
        the address plus 0x100 (RO) and is loaded at a commit (section 6).
TBL     Table class: read always, written only while disabled.
W1C     Write one to clear.
W1S     Write one to set.
WO      Write only, pulse. Reads return 0.
======  ==================================================================

The map is summarised below. Addresses are byte offsets. Any offset not listed
below 0x800, and any offset at or above 0x1000, is unmapped.

==========  ===================  ====  ==========================================
Offset      Name                 Type  Content
==========  ===================  ====  ==========================================
0x000       ID                   RO    Block identifier
0x004       UNITS                RO    Units present
0x008       CTRL                 RW    Enable, safe-point request
0x00C       STATUS               RO    Controller state
0x010       COMMIT               W1S   Commit request, pending flag
0x014       FAULT_CLEAR          WO    Clears latched faults
0x018       IRQ_STATUS           W1C   Interrupt status
0x01C       IRQ_ENABLE           RW    Interrupt enable
0x020       TIMESTAMP            RO    µs timestamp
0x024       EPOCH_COUNT          RO    Epochs since reset
0x028       TABLE_ERR_INFO       RO    Cause of the last refused enable
0x02C       DROOP_STATUS         RO    Droop and stretch per cluster
0x030       THROTTLE             RO    Throttle level at the pins per cluster
0x034       THERM_STATUS         RO    Zones throttling, stale sensors
0x038       THERM_CEIL0..1       RO    Thermal ceilings, clusters 0-3, 4-7
0x040       FCODE_ACK0..1        RO    Acknowledged codes, clusters 0-3, 4-7
0x048       GRANT0..1            RO    Arbiter grants, clusters 0-3, 4-7
0x050       CLK_STATUS           RO    Clock busy and fault per cluster
0x054       RAIL_STATUS          RO    Acknowledged and target voltage codes
0x058       RAIL_PWR             RO    Rail powers
0x05C       TOTAL_PWR            RO    Total power of the last µs
0x060       WINDOW0..2           RO    Window values (0x060, 0x064, 0x068)
0x06C       HEADROOM             RO    Headroom of the tightest window
0x070       LAMBDA               RO    λ
0x074       CEILING              RO    Limiter and overcurrent ceilings
0x078       I_FILT               RO    Filtered compute current
0x07C       RAIL_VMED            RO    Median voltage per rail
0x080       RAIL_IMED            RO    Median current per rail
0x084       PROXY_RAIL           RO    Proxy rail estimate
0x088       PROXY_SCALE          RO    Proxy calibration scale
0x08C       CLIMB_BASE0..1       RO    Climber base codes, clusters 0-3, 4-7
0x094       CLIMB_STATUS         RO    Sign pattern and pair state
0x098       CLIMB_PAIRS          RO    Climber pair count and state
0x09C       CLIMB_STEP           RO    Climber step size per cluster
0x0A0       ZONE_TEMP0..8        RO    Zone temperatures (0x0A0 to 0x0C0)
0x0C4       DROOP_COUNT0..3      RO    Droop events, two clusters a word
0x0D4       REG_RETRY            RO    Regulator retries per rail
0x0D8       REG_UNEXP            RO    Unexpected regulator acks per rail
0x0DC       CLK_UNEXP            RO    Unexpected clock acks
0x0E0       OVERRUN              RO    Activity overruns
0x0E4       PAIR_DISCARD         RO    Discarded climber pairs
0x0E8       LOG_DROP             RO    Dropped log events
0x0EC       PROXY_STATUS         RO    Calibration frozen, scale at a bound
0x0F0       LOG_CLEAR            WO    Clears log counters, energy or events
0x100       MODE                 SH    Mode, droop response
0x104       TIMEBASE             SH    Cycles per µs, epoch length
0x108       FMAX0..1             SH    Firmware maximum frequency
0x110       FIXED0..1            SH    Fixed operating point
0x118       RAIL_CFG             SH    Load-line guards, uncore entry, slews
0x11C       TELEM_GAIN           SH    Rail power gains
0x120       TELEM_CFG            SH    Staleness, overcurrent ceiling
0x124       LIMIT0..2            SH    Window limits (0x124, 0x128, 0x12C)
0x130       GUARD01              SH    Guard bands of windows 0 and 1
0x134       GUARD2               SH    Guard band of window 2
0x138       ALPHA01              SH    α of windows 0 and 1
0x13C       ALPHA2               SH    α of window 2
0x140       WSHIFT               SH    Update interval exponents
0x144       ILIMIT               SH    Current limit and guard
0x148       LAMBDA_CFG           SH    Shift of λ's error
0x14C       LAMBDA_RANGE         SH    λ clamp range
0x150       CEIL_CFG             SH    Ceiling step and rise settings
0x154       REG_TMO              SH    Regulator timeout base per rail
0x158       REG_TMO_CODE         SH    Timeout per code, retries
0x15C       REG_DRAIN            SH    Acknowledge drain time
0x160       CLK_TMO              SH    Hop and relock timeouts
0x164       QUIET                SH    Quiet period, bridge throttle level
0x168       DROOP_CFG            SH    Droop threshold, hysteresis, levels
0x16C       DROOP_TIME           SH    Droop hold and ramp times
0x170       CLIMB_CFG0           SH    Climber step settings
0x174       CLIMB_CFG1           SH    Climber seed and settle time
0x178       CLIMB_CFG2           SH    Climber shifts and phase threshold
0x17C       CLIMB_DEAD           SH    Climber dead band
0x180       THERM_THRESH0..8     SH    Zone thresholds (0x180 to 0x1A0)
0x1A4       THERM_CFG            SH    Hysteresis, step, trip code, trip count
0x1A8       THERM_TIME           SH    Step interval, sensor staleness
0x1AC       THERM_FLOOR          SH    Thermal ceiling floor
0x1B0       PROXY_VMAP           SH    Voltage map of the stale path and of the climber's rail estimates
0x1B4       PROXY_CAL            SH    Calibration interval and step
0x1B8       PROXY_SCALE_RANGE    SH    Calibration scale bounds
0x1BC       PROXY_BASE           SH    Base power of the rail estimate
0x1C0       LOG_CFG              SH    Event mask
0x1C4       PROXY_LEAK           SH    Leakage table grid
0x1C8       PROXY_DYN            SH    Activity shift, calibration dead band
0x1CC       CLIMB_CFG3           SH    Binary point of λ in the step rule
0x1D0       LAMBDA_ADAPT         SH    Span of λ's shift, bound of λ's move
0x200       (active copies)      RO    Active copy of each SH register
                                       at its offset plus 0x100
0x300       SAFE                 TBL   Safe point
0x400       VF_COMPUTE0..31      TBL   Compute V/F table (0x400 to 0x47C)
0x480       VF_UNCORE0..31       TBL   Uncore V/F table (0x480 to 0x4FC)
0x500       LEAK0..63            TBL   Leakage table (0x500 to 0x5FC)
0x600       ACT_WEIGHT0..15      TBL   Activity weights (0x600 to 0x63C)
0x640       ZONE_MAP0..15        TBL   Sensor zone map (0x640 to 0x67C)
0x700       PROXY_CLUSTER0..7    RO    Cluster power estimates (0x700 to 0x71C)
0x720       CLIMB_GT0..3         RO    Throughput gradients (0x720 to 0x72C)
0x730       CLIMB_GP0..3         RO    Power gradients (0x730 to 0x73C)
0x800       (log windows)        RO    Section 5.6
==========  ===================  ====  ==========================================

The active copy of an SH register is at its offset plus 0x100 for every SH
offset from 0x100 to 0x1D0. Offsets between 0x200 and 0x2FC that have no SH
register at minus 0x100 are unmapped, and so are 0x0F4 to 0x0FC and 0x740 to
0x7FC.

5.2 Direct registers
--------------------

The fields of the direct registers follow. Reset values are in hexadecimal.

.. rubric:: ID (0x000, RO)

=======  ========  =========  =========================================
Bits     Field     Reset      Description
=======  ========  =========  =========================================
31:0     ID        4C590100   Block identifier and version
=======  ========  =========  =========================================

.. rubric:: UNITS (0x004, RO)

One bit per unit, set when the unit is present: 0 regs, 1 timebase, 2 telem,
3 proxy, 4 limit, 5 climb, 6 therm, 7 droop, 8 arb, 9 dvfs, 10 log. The
present build reads 0x000007FF.

.. rubric:: CTRL (0x008, RW)

=======  ==========  =====  ==================================================
Bits     Field       Reset  Description
=======  ==========  =====  ==================================================
0        EN          0      Controller enable (section 5.3)
1        SAFE_REQ    0      Firmware safe-point request, held while set
=======  ==========  =====  ==================================================

.. rubric:: STATUS (0x00C, RO)

=======  ==============  ====================================================
Bits     Field           Description
=======  ==============  ====================================================
0        ENABLED         Controller enabled
1        COMMIT_PENDING  A commit waits for the next epoch boundary
2        RUNNING         Start-up safe point acknowledged, arbiter followed
3        QUIET           Quiet period of the enable sequence
4        SAFE            Safe point active (including start-up)
5        PARTIAL_SAFE    Safe point active with a clock fault
6        TRIP            Thermal trip latched
7        CEIL_ACTIVE     Limiter ceiling active
9:8      REG_FAULT       Final regulator fault per rail
11:10    STALE           Rail telemetry stale per rail
13:12    OC              Registered overcurrent alert per rail
14       OC_ACTIVE       Overcurrent ceiling active
=======  ==============  ====================================================

After reset STATUS reads 0x00000C10: both rails are stale and the controller
is at the safe point (section 10.5).

.. rubric:: COMMIT (0x010, W1S)

Bit 0, PENDING, reset 0. Writing 1 requests a commit at the next epoch
boundary. Reads return the pending flag. The flag clears when the commit is
made (section 6).

.. rubric:: FAULT_CLEAR (0x014, WO)

Writing 1 to bit 0 clears the clock faults, the final regulator faults and the
safe point latched by exhausted retries (section 10.4). A thermal trip is not
cleared.

.. rubric:: IRQ_STATUS (0x018, W1C) and IRQ_ENABLE (0x01C, RW)

Both reset to 0. ``irq`` is the OR of the IRQ_STATUS bits whose IRQ_ENABLE
bit is set, registered, so it follows a change of either by one cycle. The status bits are set by the
events below.

=====  ==============  ====================================================
Bit    Name            Set when
=====  ==============  ====================================================
0      TABLE_ERR       An enable is refused, or a commit made while enabled
                       leaves no usable compute entry (section 5.3)
1      COMMIT_DONE     A commit is made
2      REG_RETRY       A regulator command is retried
3      REG_FAULT       A final regulator fault is raised
4      SAFE            The safe point is entered (not at start-up)
5      CLK_FAULT       A clock acknowledge times out
6      STALE           A rail becomes stale or fresh
7      OC_COMPUTE      The compute overcurrent alert rises
8      OC_UNCORE       The uncore overcurrent alert rises
9      THERM_TRIP      The thermal trip is raised
10     THERM_THROT     A zone starts throttling
11     DROOP           A droop event starts
12     PAIR_DISCARD    A climber pair is discarded
13     LOG_OVERFLOW    The event log drops an event
14     UNEXP_ACK       An acknowledge arrives with nothing outstanding
15     ACT_OVERRUN     An activity batch is replaced before use
=====  ==============  ====================================================

.. rubric:: Read-only status words

The table below gives the fields of the read-only status registers. Codes of
clusters 0 to 3 are in the first word of a pair, in bytes 0 to 3, and clusters
4 to 7 in the second.

==================  ==========================================================
Register            Fields
==================  ==========================================================
TIMESTAMP           [31:0] µs timestamp of the timebase
EPOCH_COUNT         [31:0] epoch boundaries since reset, wraps
TABLE_ERR_INFO      [0] compute table not monotone, [1] uncore table not
                    monotone, [2] SAFE.FCODE zero or above compute entry 0,
                    [3] SAFE.VCODE_C below compute entry 0, [4] SAFE.VCODE_U
                    below uncore entry 0, [5] no usable compute entry.
                    Written at each refused enable, cleared at a successful
                    one. Bit 5 is also written at each commit made while
                    enabled (section 5.3).
DROOP_STATUS        [7:0] droop active per cluster, [15:8] ``stretch_req``
                    per cluster
THROTTLE            [3c+2:3c] throttle level at the pins, cluster c
THERM_STATUS        [8:0] zone throttling, [31:16] sensor stale
THERM_CEIL0..1      thermal ceiling per cluster
FCODE_ACK0..1       acknowledged frequency code per cluster
GRANT0..1           arbiter grant per cluster
CLK_STATUS          [7:0] clock busy, [15:8] clock fault
RAIL_STATUS         [7:0] acknowledged compute code, [15:8] acknowledged
                    uncore code, [23:16] compute target, [31:24] uncore target
RAIL_PWR            [15:0] compute, [31:16] uncore
TOTAL_PWR           [17:0] total power taken by the limiter in the last µs
WINDOW0..2          [17:0] window value
HEADROOM            [18:0] signed headroom, sign-extended to 32 bits
LAMBDA              [15:0] λ
CEILING             [7:0] limiter ceiling, [8] ceiling active, [23:16]
                    overcurrent ceiling code, [24] overcurrent ceiling active
I_FILT              [11:0] filtered compute current
RAIL_VMED           [11:0] compute median voltage, [27:16] uncore
RAIL_IMED           [11:0] compute median current, [27:16] uncore
PROXY_RAIL          [17:0] proxy rail estimate
PROXY_SCALE         [15:0] proxy scale
CLIMB_BASE0..1      climber base code per cluster
CLIMB_STATUS        [7:0] sign pattern of the present pair, [15:8] clusters
                    whose last pair was discarded, [23:16] clusters left out
                    of the present pair, [31:24] clusters parked at their
                    entry top
CLIMB_PAIRS         [15:0] completed pairs, [16] pair in progress, [17]
                    budget cut, [18] halved δ, [28:24] pair entry
CLIMB_STEP          [4c+3:4c] step size of cluster c
ZONE_TEMP0..8       [9:0] zone temperature, [16] zone stale
DROOP_COUNT0..3     [15:0] even cluster, [31:16] odd cluster
REG_RETRY           [15:0] compute, [31:16] uncore
REG_UNEXP           [15:0] compute, [31:16] uncore
CLK_UNEXP           [15:0] all clusters
OVERRUN             [15:0] all clusters
PAIR_DISCARD        [15:0] pairs
LOG_DROP            [15:0] events
PROXY_STATUS        [0] calibration frozen, [1] scale at SCALE_MIN, [2] scale
                    at SCALE_MAX
PROXY_CLUSTER0..7   [17:0] power estimate of cluster 0 to 7
CLIMB_GT0..3        filtered throughput gradient, [15:0] cluster 2n, [31:16]
                    cluster 2n + 1
CLIMB_GP0..3        filtered power gradient, same layout as CLIMB_GT
==================  ==========================================================

Counters are 16 bits, saturate at 0xFFFF and are cleared only by reset. The
limiter's words (TOTAL_PWR to I_FILT) read 0 until the first µs tick after
reset, except CEILING, which reads 0x00FF00FF (both ceilings inactive at
255).

.. rubric:: LOG_CLEAR (0x0F0, WO)

Each bit written as 1 clears one group of the log. The log sees a one-cycle
clear pulse in the cycle after the write completes. Reads return 0.

=======  ==========  ====================================================
Bits     Field       Clears
=======  ==========  ====================================================
0        RESIDENCY   Cluster and rail residency counters
1        ENERGY      Energy accumulators
2        EVENTS      Event FIFO
=======  ==========  ====================================================

5.3 Enable
----------

A write that sets CTRL.EN while the controller is disabled starts an enable
check. From the cycle after that write, table writes complete with
``pslverr``. The check is made in the cycle after the write and tests that:

- both V/F tables are legal (section 1.2),
- SAFE.FCODE is non-zero and at most ``fcode`` of compute entry 0,
- SAFE.VCODE_C is at least ``vcode`` of compute entry 0,
- SAFE.VCODE_U is at least ``vcode`` of uncore entry 0,
- compute entry 0 is usable, that is its ``vcode`` plus LL_GUARD_C is at most
  255.

A legal compute table is non-decreasing, so it has a usable entry if and only
if entry 0 is usable. The last test takes the LL_GUARD_C that is active in
the check cycle, which includes a commit made in the cycle of the CTRL write.
A commit that is still pending at the check is tested when it is made.

If every test passes, CTRL.EN and STATUS.ENABLED are set. Otherwise CTRL.EN
stays 0, TABLE_ERR_INFO records the failing tests, IRQ_STATUS.TABLE_ERR is set
and the tables are writable again. Either way the outcome is visible to the
next APB transfer, even one whose setup cycle is the check cycle. The units see
the enable from the cycle after the check. A write of CTRL also writes
SAFE_REQ, whatever the outcome of the check. Writing CTRL.EN = 1 while
enabled has no effect. Writing CTRL.EN = 0 disables the controller at once
(section 10.5).

A commit made while the controller is enabled, that is with STATUS.ENABLED
set in the commit cycle, repeats the usable-entry test with the new
LL_GUARD_C and writes the result to TABLE_ERR_INFO bit 5. If compute entry 0
is then unusable, IRQ_STATUS.TABLE_ERR is set as well. The commit is still
made in full and the controller stays enabled. Until a later commit makes
entry 0 usable again, the arbiter grants SAFE.FCODE to every cluster and
targets compute code 255 (section 10.1), so the clusters fall to the safe
code, the compute rail rises to its highest code and a start-up in progress
completes there. A commit made while disabled is not tested, because the next
enable tests it.

.. rubric:: Events

The register file logs the events below as source 0 of the log. Their codes,
INDEX and DATA are given in section 15.4.

============  ==================================================
Event         Raised by
============  ==================================================
EV_COMMIT     A commit (section 6)
EV_ENABLE     An enable check that passes
EV_DISABLE    A CTRL write that clears EN while enabled
EV_TABLE_ERR  An enable check that refuses the enable, or a
              commit made while enabled that leaves no usable
              compute entry
============  ==================================================

The register file presents one event at a time and holds it until the log
takes it (section 15.4). In each cycle in which its output is empty or taken,
it chooses at most one event, which it presents from the next cycle. An event
that is raised and not chosen waits in a pending slot of its kind. There are
three slots, each holding one event.

============  ======================================================  =====
Slot          Events                                                  Order
============  ======================================================  =====
Control       EV_ENABLE, EV_DISABLE, EV_TABLE_ERR of an enable check  1
Commit        EV_COMMIT                                               2
Commit error  EV_TABLE_ERR of a commit                                3
============  ======================================================  =====

The choice takes the first kind in the order above that has an event, either
waiting in its slot or raised in that cycle. A control event is raised in its
own cycle, that is the outcome of an enable check in the check cycle and a
disable in the access cycle of its CTRL write. A commit raises its EV_COMMIT,
and its EV_TABLE_ERR when it leaves no usable compute entry, in the commit
cycle. The EV_COMMIT of a commit is therefore always logged before its table
error. While the log takes every event and no control event is near a commit
in cycle *t*, the two events are presented in cycles *t* + 1 and *t* + 2.

A write of CTRL waits in its access phase, with ``pready`` low, while any slot
holds an event. It completes in the first access cycle in which every slot is
empty at the start of the cycle, and only then has its effect. A CTRL write
raises at most one control event, and a commit raises at most one event of
each commit kind. Commits are at least 200 cycles apart (section 7), and the
log takes a held event of the register file within the service bound of
section 15.4 while the FIFO has room. No slot is therefore ever written while
it holds an event, and no event of the register file is lost while the FIFO
has room. While the log takes every event, an event waits in its slot for at
most two cycles, so a CTRL write then waits at most two cycles.

5.4 Shadowed registers
----------------------

The fields of the SH registers follow. Each is read and written at its offset
as the shadow copy. Reset values apply to both copies.

==================  =======  ========================  ========  ===================================
Register            Bits     Field                     Reset     Use
==================  =======  ========================  ========  ===================================
MODE                1:0      MODE                      0         0 fixed, 1 cap-and-climb,
                                                                 2 energy-efficiency, 3 thermal-only
MODE                4        DROOP_STRETCH             1         Droop answered by stretch
MODE                5        DROOP_THROTTLE            1         Droop answered by throttle
TIMEBASE            9:0      CYCLES_PER_US             190       Cycles per µs (400)
TIMEBASE            29:16    EPOCH_US                  64        Epoch length in µs (100)
FMAX0..1            8c+7:8c  FMAX                      FF        Firmware maximum per cluster
FIXED0..1           8c+7:8c  FIXED                     20        Fixed point per cluster
RAIL_CFG            7:0      LL_GUARD_C                0         Compute load-line guard, codes
RAIL_CFG            15:8     LL_GUARD_U                0         Uncore load-line guard, codes
RAIL_CFG            20:16    UNCORE_SEL                0         Uncore table entry
RAIL_CFG            27:24    SLEW_C                    0         Compute slew code
RAIL_CFG            31:28    SLEW_U                    0         Uncore slew code
TELEM_GAIN          15:0     GAIN_C                    4000      Compute power gain
TELEM_GAIN          31:16    GAIN_U                    4000      Uncore power gain
TELEM_CFG           7:0      STALE_US                  4         µs without a sample to stale
TELEM_CFG           15:8     OC_FCODE                  20        Overcurrent ceiling code
TELEM_CFG           23:16    OC_HOLD_US                8         Overcurrent hold after the alert
LIMIT0..2           17:0     LIMIT                     3FFFF     Window limit
GUARD01             15:0     GUARD0                    0         Window 0 guard band
GUARD01             31:16    GUARD1                    0         Window 1 guard band
GUARD2              15:0     GUARD2                    0         Window 2 guard band
ALPHA01             15:0     ALPHA0                    051F      Window 0 α
ALPHA01             31:16    ALPHA1                    028F      Window 1 α
ALPHA2              15:0     ALPHA2                    0106      Window 2 α
WSHIFT              3:0      SHIFT0                    0         Window 0 update exponent
WSHIFT              7:4      SHIFT1                    2         Window 1 update exponent
WSHIFT              11:8     SHIFT2                    8         Window 2 update exponent
ILIMIT              11:0     ILIMIT                    FFF       Current limit
ILIMIT              27:16    IGUARD                    0         Current guard band
LAMBDA_CFG          3:0      LAMBDA_SHIFT              3         Shift of λ's error
LAMBDA_RANGE        15:0     LAMBDA_MIN                0         λ lower clamp
LAMBDA_RANGE        31:16    LAMBDA_MAX                FFFF      λ upper clamp
CEIL_CFG            3:0      STEP_SHIFT                4         Ceiling step shift
CEIL_CFG            7:4      STEP_MAX                  8         Largest ceiling step, 0 acts as 1
CEIL_CFG            15:8     RISE_US                   4         µs per ceiling rise
CEIL_CFG            23:16    CEIL_FLOOR                10        Lowest ceiling
CEIL_CFG            31:24    FALL_US                   4         µs between ceiling falls
REG_TMO             15:0     TMO_BASE_C                100       Compute timeout base, 16 cycles
REG_TMO             31:16    TMO_BASE_U                100       Uncore timeout base, 16 cycles
REG_TMO_CODE        7:0      TMO_CODE_C                10        Compute time per code, 16 cycles
REG_TMO_CODE        15:8     TMO_CODE_U                10        Uncore time per code, 16 cycles
REG_TMO_CODE        18:16    RETRIES                   2         Retries after the first issue
REG_DRAIN           15:0     DRAIN                     1000      Acknowledge drain time, 16 cycles
CLK_TMO             7:0      HOP_TMO                   40        Hop timeout, cycles
CLK_TMO             31:16    RELOCK_TMO                400       Relock timeout, 16 cycles
QUIET               15:0     QUIET                     1100      Quiet period, 16 cycles
QUIET               18:16    BRIDGE_LEVEL              4         Throttle level of the bridge
DROOP_CFG           5:0      DROOP_THRESH              10        Droop threshold
DROOP_CFG           13:8     DROOP_HYST                4         Droop hysteresis
DROOP_CFG           18:16    DROOP_LEVEL               4         Droop throttle level
DROOP_CFG           22:20    OC_LEVEL                  6         Overcurrent throttle level
DROOP_TIME          15:0     DROOP_HOLD                40        Minimum droop hold, cycles
DROOP_TIME          31:16    DROOP_RAMP                20        Cycles per ramp-down level
CLIMB_CFG0          3:0      DELTA                     4         Perturbation size, codes
CLIMB_CFG0          7:4      STEP_MIN                  1         Smallest step
CLIMB_CFG0          11:8     STEP_MAX                  8         Largest step
CLIMB_CFG0          14:12    FILT_K                    2         Gradient filter shift
CLIMB_CFG0          31:24    KAPPA                     8         Elasticity bound, 1/64 units
CLIMB_CFG1          15:0     SEED                      ACE1      LFSR seed
CLIMB_CFG1          25:16    SETTLE_US                 7         Settle point, µs
CLIMB_CFG2          5:0      T_SHIFT                   5         Throughput scale shift
CLIMB_CFG2          13:8     P_SHIFT                   0         Power scale shift
CLIMB_CFG2          23:16    PHASE_THR                 10        Phase band widening, 1/256 units
CLIMB_DEAD          15:0     DEAD_BAND                 A0        Step dead band
THERM_THRESH        9:0      THRESH                    3FF       Zone threshold, one per zone
THERM_CFG           9:0      THERM_HYST                10        Threshold hysteresis
THERM_CFG           15:12    STEP_CODES                4         Codes per ceiling step, 0 acts as 1
THERM_CFG           25:16    TRIP                      3FF       Trip code
THERM_CFG           31:28    TRIP_COUNT                4         Consecutive samples to trip
THERM_TIME          15:0     STEP_US                   64        µs per thermal step
THERM_TIME          23:16    SENSOR_STALE_US           10        µs without a code to stale
THERM_FLOOR         7:0      THERM_FLOOR               10        Lowest thermal ceiling
PROXY_VMAP          15:0     VMAP_SLOPE                100       Voltage map slope, 1/256 units
PROXY_VMAP          27:16    VMAP_OFFSET               0         Voltage map offset
PROXY_CAL           15:0     CAL_US                    64        Calibration interval, µs
PROXY_CAL           23:16    CAL_STEP                  1         Calibration step
PROXY_SCALE_RANGE   15:0     SCALE_MIN                 0         Scale lower bound
PROXY_SCALE_RANGE   31:16    SCALE_MAX                 FFFF      Scale upper bound
PROXY_BASE          17:0     BASE_POWER                0         Base power of the rail estimate
LOG_CFG             15:0     EVENT_MASK                FFFF      Event source enables
PROXY_LEAK          11:0     LEAK_V_BASE               0         Voltage of leakage point 0
PROXY_LEAK          15:12    LEAK_V_SHIFT              9         Log2 of the voltage spacing
PROXY_LEAK          25:16    LEAK_T_BASE               0         Temperature of leakage point 0
PROXY_LEAK          31:28    LEAK_T_SHIFT              7         Log2 of the temperature spacing
PROXY_DYN           4:0      DYN_SHIFT                 10        Right shift of the activity sum
PROXY_DYN           31:16    CAL_DEAD                  0         Calibration dead band
CLIMB_CFG3          3:0      LAMBDA_SHIFT              4         Binary point of λ in the step rule
LAMBDA_ADAPT        3:0      LAMBDA_SPAN               3         Largest extra shift of λ's error
LAMBDA_ADAPT        31:16    LAMBDA_MOVE               80        Bound of λ's move per pair, 0 none
==================  =======  ========================  ========  ===================================

Reset values in the table are hexadecimal. Timer fields marked "16 cycles"
count units of 16 clock cycles (40 ns at 400 MHz). LEAK_V_BASE is a 12-bit
voltage sample code and LEAK_T_BASE a 10-bit temperature code. CAL_DEAD is in
the common power unit.

The reset value of QUIET covers the longest regulator timeout and the longest
relock timeout at the reset values of their registers, because a peer may
finish a transfer begun before a reset (section 10.5). At reset TMO_BASE is
256 and TMO_CODE is 16 on either rail, with the slew code at 0. A command over
255 codes then has N = 256 + 255 × 16 = 4336, and its timeout ends at most
16 × 4336 + 18 = 69,394 cycles after the issue (section 10.7). A relock times
out at most 16 × 1024 + 17 = 16,401 cycles after its request. The quiet period
lasts at least 16 × QUIET + 1 cycles, so QUIET must be at least 4338 (0x10F2).
The reset value 0x1100 (4352) gives at least 69,633 cycles (174.1 µs).

5.5 Tables
----------

Table registers are written only while CTRL.EN is 0 and no enable check is
pending. The fields follow.

==================  =======  ==========  ========  ===============================
Register            Bits     Field       Reset     Use
==================  =======  ==========  ========  ===============================
SAFE                7:0      FCODE       10        Safe frequency code
SAFE                15:8     VCODE_C     20        Safe compute voltage code
SAFE                23:16    VCODE_U     20        Safe uncore voltage code
VF_COMPUTE0..31     7:0      FCODE       0         Entry frequency code
VF_COMPUTE0..31     15:8     VCODE       0         Entry voltage code
VF_UNCORE0..31      15:0     (as above)  0         Uncore entry
LEAK0..63           15:0     LEAK        0         Leakage, entry 8v + t
ACT_WEIGHT0..15     15:0     WEIGHT      0         Activity weight
ZONE_MAP0..15       3:0      ZONE        s/2       Zone of sensor s, 9 to 15 unused
==================  =======  ==========  ========  ===============================

5.6 Log windows
---------------

Offsets 0x800 to 0xFFC are served by the log. The words it answers are listed
below, with c a cluster (0 to 7), r a rail (0 compute, 1 uncore) and i a V/F
table entry (0 to 31).

==============  ============================  =================================
Offset          Name                          Content
==============  ============================  =================================
0x800 + 4n      RESIDENCY, n = 32c + i        µs cluster c spent at compute
                                              entry i
0xC00 + 4n      RAIL_RESIDENCY, n = 32r + i   µs rail r spent at entry i of
                                              its table
0xD00 + 8k      ENERGY_LOW k                  Bits 31:0 of accumulator k
0xD04 + 8k      ENERGY_HIGH k                 Bits 47:32 of accumulator k
0xE00           EVENT_LOW                     Head entry, low word
0xE04           EVENT_HIGH                    Head entry, high word, pops it
0xE08           EVENT_COUNT                   Entries in the FIFO
==============  ============================  =================================

The energy accumulators are numbered as follows: k = 0 is the measured
compute rail, k = 1 the measured uncore rail and k = 2 + c the estimate of
cluster c, so the energy words end at 0xD4C. Reading the low word of an
accumulator loads a snapshot of its high word, and a read of the high word
returns that snapshot.

The event entry format, the sources and the event codes are given in section
15.

A read may insert up to 8 wait states (section 3.1). Every other offset of
the windows, and every write to them, completes with ``pslverr`` and read
data 0.

6 Commit
========

Firmware writes shadow copies and then writes COMMIT.PENDING = 1. At the next
epoch boundary (the cycle with the timebase's epoch tick high) every active
copy is loaded from its shadow copy in that one cycle, COMMIT.PENDING clears,
and IRQ_STATUS.COMMIT_DONE is set. Units see the new values from the cycle
after the boundary. Commits are made whether or not the controller is enabled.

The outcomes of requests that meet in one cycle are given below.

====================================================  ========================================
Meeting                                               Outcome
====================================================  ========================================
Shadow write completes in the commit cycle            The active copy takes the value before
                                                      the write. The new value waits in the
                                                      shadow for the next commit.
COMMIT written while a commit is pending              No change. One commit is made.
COMMIT written in the commit cycle                    The commit is made, and PENDING stays
                                                      set for the next boundary.
W1C of a status bit in the cycle a unit sets it       The bit stays set.
FAULT_CLEAR in the cycle a fault is raised            The new fault stays.
Table write after the CTRL write that sets EN         ``pslverr`` unless the check has refused
                                                      the enable (section 5.3).
Commit in the cycle of the CTRL write that sets EN    The enable check tests the new
                                                      LL_GUARD_C.
Commit in the check cycle of an enable that passes    The commit is tested as one made while
                                                      enabled (section 5.3).
Commit in the check cycle of an enable, or in the      The control event is logged first, then
access cycle of a disable                             EV_COMMIT and any EV_TABLE_ERR of the
                                                      commit (section 5.3).
APB read of a counter in the cycle it increments      The value before the increment.
IRQ_ENABLE written in the cycle a status bit is set   ``irq`` follows both one cycle later.
====================================================  ========================================

7 Timebase
==========

The timebase counts ``clk`` cycles. ``us_tick`` is high for one cycle every
C cycles, where C is the active CYCLES_PER_US (values below 20 act as 20,
because the telemetry and limiter sequences take up to 16 cycles a µs). The
first tick is high in the (C + 1)-th cycle with ``rst_n`` high. The TIMESTAMP
register increments at the edge that raises ``us_tick`` and wraps at
2\ :sup:`32`.

The epoch counter counts µs ticks. ``epoch_tick`` is high together with the
µs tick that completes E microseconds, where E is the active EPOCH_US clamped
to 10 to 10,000. The pair phase is 0 in the first epoch after reset and
toggles at each epoch tick (the + half is phase 0, the − half phase 1).
EPOCH_COUNT increments at the edge that ends the epoch-tick cycle, so a read
whose setup cycle is the tick sees the new TIMESTAMP and the old EPOCH_COUNT.
The pair phase already shows the new epoch's phase in the tick cycle. A change of CYCLES_PER_US or
EPOCH_US takes effect from the next count, and an epoch already longer than
the new length ends at the next µs tick.

8 Telemetry
===========

8.1 Median and power
--------------------

Each rail keeps its last three voltage samples and its last three current
samples. The median voltage and median current are the middle values of the
three. They are updated in the cycle after each valid sample once at least
three samples have been taken since the rail last became stale, and they hold
otherwise.

At each µs tick the telemetry unit takes a snapshot of the medians of both
rails and computes each rail's power on one shared multiplier:

``rail_pwr[r] = (((v_med[r] × i_med[r]) >> 8) × GAIN[r]) >> 16``

with every product unsigned and truncated. The result is below 2\ :sup:`16`
for every input, so it does not saturate. The two powers are presented
together, with a one-cycle valid, within 8 cycles of the tick. A stale rail's
medians hold, so its power repeats its last fresh value.

8.2 Staleness
-------------

Each rail counts µs ticks since its last valid sample (a sample in the tick
cycle counts as before the tick, so the count restarts at 0). The rail becomes
stale in the cycle after the count reaches STALE_US (0 acts as 1). A stale
rail becomes fresh in the cycle after the third valid sample taken since it
became stale. Both rails are stale after reset. Each change of a rail's state
sets IRQ_STATUS.STALE and logs EV_STALE or EV_FRESH (section 15.4).

8.3 Overcurrent
---------------

Each ``oc_alert[r]`` is registered once. The registered compute alert drives
the overcurrent ceiling: the ceiling is OC_FCODE while the registered alert is
high and for OC_HOLD_US µs ticks after it falls, and 255 otherwise
(STATUS.OC_ACTIVE shows which). The hold uses the OC_HOLD_US active in the
last cycle in which the registered alert is high. The same registered alert
reaches the throttle merge of the droop unit, so that the pins answer within
4 cycles. A rising registered alert sets IRQ_STATUS.OC_COMPUTE or OC_UNCORE
and logs EV_OC in the cycle after it rises. The uncore alert has no other effect.

8.4 Latency
-----------

With T the cycle of a µs tick, the medians' snapshot is taken in cycle T and
the power valid is high in cycle T + 5. The snapshot includes every sample
whose valid was in cycle T − 1 or earlier, and not a sample in cycle T. The registered overcurrent alert and the
overcurrent ceiling follow the pin by one cycle. The overcurrent ceiling does
not depend on CTRL.EN. The interrupt status bit of a
rising alert is set at the edge after the registered alert rises, so it reads
set from the second cycle after the pin.

8.5 Reset
---------

Reset clears the medians, the sample counts, both rail powers and the
registered alerts, sets the overcurrent ceiling to 255 and makes both rails
stale. Samples and alerts in reset cycles are ignored. A sample in the first
cycle after reset is the first of the three that make a rail fresh, so a rail
sampled in the first three cycles after reset is fresh, with the medians of
those three samples, from the fourth cycle.

9 Limiter
=========

9.1 Total power
---------------

The limiter acts once per µs, on the telemetry unit's power valid. The total
power is

``x = sat18(Pc + Pu)``

where Pu is the uncore power and Pc is the compute power, or, while the
compute rail is stale, the proxy's latest rail estimate. If the proxy has
produced no estimate since reset, the compute power (which then holds its last
fresh value) is used. TOTAL_PWR shows x.

9.2 Windows
-----------

Window *i* (0 fast, 1 mid, 2 slow) accumulates x every µs. Its state Y
holds 8 fraction bits (units of 1/256 of the power unit). After 2\ :sup:`s`
samples, where s is SHIFTi clamped to 0 to 10, it takes the mean
``m = acc >> s``, clears the accumulator and updates

``d = 256 × m − Y``, ``q = (ALPHAi × |d| + 2^16 − 1) >> 16``, ``Y ← Y + q`` if
d ≥ 0, else ``Y ← Y − q``.

The window value is ``y = Y >> 8``, the integer part. WINDOWi shows y, and the
headroom and the ceiling use y. Because q is rounded up and never exceeds ``|d|``,
Y never passes 256 × m and reaches it exactly under a steady mean when ALPHAi
is not 0, so y then equals m.

Every window value starts at 0 after reset and runs whether or not the
controller is enabled. A commit restarts every window's sample count and
accumulator (the window values are kept), so that a changed SHIFTi never
averages samples taken under the old one. The sample of the commit's own µs
is the first of the new interval. The time constant is 2\ :sup:`s` / (ALPHAi / 65536) µs.
The current filter uses window 0's s and α on the compute rail's median
current, snapshotted at the same µs tick as the power, with the same update
and the same 8 fraction bits. I_FILT shows its integer part, which the ceiling
uses as the filter value.

9.3 Headroom and λ
------------------

The headroom is ``h = min over i of (LIMITi − yi)``, a signed 19-bit value,
shown in HEADROOM. It does not enter λ. The climber forms its own headroom,
for power and for current, from present values (section 14.7.1).

λ is the climber's price of a watt. It moves only at the climber's price
strobe, which the climber raises for one cycle *S* after each pair end
(section 14.7.5) with three values in budget units: its asks *A* (unsigned,
20 bits), its largest single ask *M* (``climb.ask_max``, unsigned, 20 bits)
and its headroom *H* (signed, 21 bits). The error is ``e = A − H``.

The size of the move adapts to the error. The limiter keeps an extra shift
*j* (0 to LAMBDA_SPAN), the sign of the last error and a flag that marks that
sign valid. These three are the sign history. A strobe computes, in this
order:

1. The new extra shift *j'*. It is 0 when ``|e| > M``. Otherwise, when the
   stored sign is valid, it is ``min(j + 1, LAMBDA_SPAN)`` if (e < 0) differs
   from the stored sign and ``max(j − 1, 0)`` if it is the same. With no valid
   sign, *j'* = *j*.
2. The history update. The stored sign takes (e < 0), the flag is set and *j*
   takes *j'*.
3. The move ``u = e >>> (LAMBDA_SHIFT + j')``, an arithmetic (floor) shift,
   limited to ``−LAMBDA_MOVE ≤ u ≤ LAMBDA_MOVE`` when LAMBDA_MOVE is not 0.
4. ``λ ← min(max(λ + u, LAMBDA_MIN), LAMBDA_MAX)``. LAMBDA_MAX wins if the
   range is empty.

The limiter also keeps a cut flag. The flag is set at the end of every cycle
in which the limiter ceiling is active (section 9.4), and cleared at the end of
every cycle that holds a price strobe and of every cycle in which λ is held. A
clear wins over a set in the same cycle. A strobe finds the flag set when the
flag is set in cycle *S* or the ceiling is active in cycle *S*. Such a strobe
with e < 0 skips steps 1 to 3 and takes u = 0 in step 4, so the sign history
is left unchanged. With e ≥ 0 the flag has no effect.

The move uses the updated shift, so a sign change halves the very move that
shows it. The settings (LAMBDA_SHIFT, LAMBDA_SPAN, LAMBDA_MOVE, LAMBDA_MIN and
LAMBDA_MAX) are those active in cycle *S*. The limiter takes *e*, *M* and the
settings in cycle *S*, reads and writes the sign history in cycle *S* + 1, and
loads λ at the end of cycle *S* + 2. λ is seen from *S* + 3.

While the climber does not run (``climb.running`` low, section 14.1) or the
controller is disabled, λ is held and follows the present LAMBDA_MIN: in every
such cycle λ takes LAMBDA_MIN at the end of the cycle. A strobe is dropped when
λ is held in any cycle from *S* to *S* + 2. λ therefore enters every climbing
mode at its floor and never winds up against a plant that nothing climbs
(fixed mode, thermal-only mode, a safe point).

The sign history is cleared (*j* = 0, no valid sign) at the end of every cycle
in which λ is held, and at the end of cycle *E* + 1 for a commit at epoch
tick *E*, which is the first cycle with the new active values. The clear
overrides a history update of the same cycle. After reset λ is 0 and the
history is clear. A commit never changes a move once its strobe is taken. A
strobe in cycle *S* ≤ *E* completes with the settings of cycle *S* and the
history it reads in *S* + 1, and the history is cleared after it. A strobe in
cycle *S* ≥ *E* + 1 uses the new settings and finds the history clear.

With these rules λ rises while the climber asks for more than its headroom,
falls by the unused headroom when nothing is asked, and rises when the present
power is over the budget level with nothing asked. At a binding cap it
settles at the marginal throughput per watt of the best use still waiting.
Near that point the asks come in whole steps, one step's cost in one pair and
the unused headroom in the next. Each sign change of the error halves the
move, down to 2\ :sup:`−(LAMBDA_SHIFT + LAMBDA_SPAN)` of the error, and each
repeated sign doubles it again. An error larger than any single ask marks a
change of cap or workload and is met at the full rate of
2\ :sup:`−LAMBDA_SHIFT`, as is the first strobe after a commit or after λ was
held. The bound keeps one pair from carrying λ past every cluster's ratio when
the unhalved asks of grown steps meet the cap, or when a cap raise leaves a
large unused headroom. A pair that leaves every cluster out raises no strobe
(section 14.7.5), so λ and the history are unchanged by it.

λ never falls at a strobe after a ceiling cut. The ceiling pulls the bases
down, so the headroom of that pair measures the cut and not the climber's own
choice, and a fall by it would take λ below the ratio of the clusters that the
cap must hold back. A cap cut still raises λ at once, because a positive error
is not affected.

No window value enters λ, because a window lags the power after a cap step
and would hold λ up long after the ceiling had met the new cap.

9.4 Frequency ceiling
---------------------

The ceiling is evaluated once per µs, after that µs's window updates, while
the controller is enabled and not in thermal-only mode. It uses four channels: the three windows with
their limits and guard bands, and the current with ILIMIT, IGUARD, the filter
value and the latest median current as its sample. For channel *i* with limit
L, guard G, value y and sample x:

- the channel is *over* when y > L − G,
- its overshoot O is the largest y − L seen (at least 0) since the channel
  was last not over, or since the ceiling last released,
- its margin is M = max(G, O >> 2),
- the channel is *hot* when it is over and x > L − M.

Each µs the ceiling then does one of the following.

==================================  ===============================================
Condition                           Action
==================================  ===============================================
Any channel hot                     Fall. The step is min(STEP_MAX, 1 + (e >>
                                    STEP_SHIFT)), where e is the largest x − (L − M)
                                    over the hot channels and STEP_MAX of 0 acts
                                    as 1. An inactive ceiling becomes active and
                                    starts from the highest held code H.
No channel hot, any channel over    Hold.
No channel over                     Rise by one code every RISE_US µs. A rise that
                                    is due waits, and the ceiling holds, while any
                                    channel's sample x is above L − G. When the
                                    ceiling is at or above the arbiter's highest
                                    grant without the limiter ceiling, a due rise
                                    releases the ceiling instead, whatever the
                                    samples.
==================================  ===============================================

H is the highest of the sequencer's held codes ``fcode_held[c]`` over the
eight clusters (section 10.3), as they read in cycle V + 13. A held code
that changes at the edge ending V + 13 counts with its old value. A held code is the frequency that a cluster runs at or is
being moved to. A grant can be far above it while a rail raise waits for its
acknowledge, and a ceiling started from that grant would spend its first falls
above every running clock and leave the power over the cap for several µs.

An inactive ceiling reads 255. The ceiling is inactive while the controller is
disabled and in thermal-only mode, whose grants do not use it (section 10.1).
A ceiling evaluated there would fall to CEIL_FLOOR against a power that
nothing limits, and the next mode would start with every cluster held at the
floor. Activation logs EV_CEIL_ON and release logs EV_CEIL_OFF (section
15.4).

A fall sets the ceiling to max(CEIL_FLOOR, b − step), where b is the present
ceiling, or H when the ceiling is inactive. A rise sets an active ceiling to
max(CEIL_FLOOR, b + 1) and a hold to max(CEIL_FLOOR, b), so the ceiling never
goes below CEIL_FLOOR, even after a commit raises the floor. An active ceiling
falls again only when at least FALL_US µs have passed since its last fall (0
acts as 1), and holds in the µs between. The activating fall is never held
back, and a release restarts the count. The spacing lets a frequency cut
reach the sampled power before the next cut, because a relock and the
telemetry take several µs, and a ceiling that fell every µs would cut far past
what the cap needs. The rise count
restarts whenever a channel is over, and at every rise. A rise that waits for
the samples keeps its count, so it is taken at the first µs with every sample
at most L − G. RISE_US of 0 acts as 1. The overshoots
are tracked only while the ceiling is evaluated, are cleared otherwise, and
include the present µs. A disable, or a commit of thermal-only mode, releases
an active ceiling at once.

The table below gives the limiter's latencies, with V the cycle of the
telemetry power valid and E the cycle of an epoch tick.

=====================================  ==========
Output                                 Cycle
=====================================  ==========
Total power                            V + 1
Windows 0, 1, 2 (when due)             V + 6, 7, 8
Current filter                         V + 9
Headroom                               V + 12
Ceiling and its active flag            V + 15
λ                                      S + 3
=====================================  ==========

Note that the ceiling acts on every window, so a mid or slow limit below the
fixed point's power is enforced in fixed mode too. The margin term O >> 2
keeps the ceiling falling after a large cap step until the sample is well
below the limit, so that the lagging fast window crosses the limit within two
time constants. A due rise waits for the samples because the windows lag the
power. A ceiling that rose while only the windows were under their limits
would keep raising the power until the fast window caught up with it, and the
fast window would then pass the cap.

10 Arbiter and sequencer
========================

10.1 Arbiter
------------

For each cluster the arbiter forms, from the active configuration:

- the mode request: FIXED in fixed mode, the climber's request in cap-and-climb
  and energy-efficiency modes, FMAX in thermal-only mode,
- the unprotected request u = min(mode request, FMAX),
- the protective ceiling p = min(thermal ceiling, overcurrent ceiling, limiter
  ceiling), without the limiter ceiling in thermal-only mode,
- the grant g = min(u, p), clipped into [SAFE.FCODE, top], where top is the
  ``fcode`` of the highest compute entry whose guarded voltage code
  ``vcode + LL_GUARD_C`` is at most 255.

The clip is max(min(g, top), SAFE.FCODE). While the safe point is active
every grant is SAFE.FCODE. A grant is marked urgent when p < u, taken before
the clip. A grant may use a divider hop when the overcurrent ceiling is active
or the thermal trip is raised. Both flags are formed during the safe point
too. The arbiter also gives the limiter its highest grant without the limiter
ceiling (the maximum over the clusters of the clipped min(u, thermal ceiling,
overcurrent ceiling), or SAFE.FCODE during the safe point).

The compute target is ``vcode(j) + LL_GUARD_C`` for the lowest entry *j* whose
guarded code is at most 255 and whose ``fcode`` is at least the highest value
of max(g, held code, wanted code) over the clusters, where g is the grant after
the safe-point override, and the held and wanted codes are the sequencer's
(section 10.3). If no
entry qualifies, the highest usable entry is taken. If no entry is usable at
all, every grant is SAFE.FCODE and the compute target is 255. The enable
check refuses such a guard, so this case arises only from a commit while
enabled (section 5.3). While the safe point is active the compute target is
the larger of SAFE.VCODE_C and that value. The uncore target is
``min(255, vcode(UNCORE_SEL) + LL_GUARD_U)`` of the uncore table, or
SAFE.VCODE_U while the safe point is active.

The arbiter is pipelined. Its outputs follow the requests, ceilings and held
codes three cycles later, and read 0 for the first three cycles after reset.
The tables change only while the controller is disabled and the other
configuration only at a commit, so the arbiter reads them directly. Its
outputs are settled three cycles after such a change.

10.2 Rail controller
--------------------

Each rail keeps its acknowledged code A, the code O of the command in flight,
a count n of issues not yet answered, a retry count and a drain timer. The
rail's floor is min(A, O) while a command is in flight and A otherwise.

A rail issues a command for its target D when no command is in flight, n is
0, the rail has no final fault, and:

- D > A (raise), or
- D < A (lower), and for the compute rail every cluster's held code is at most
  the ``fcode`` of the highest compute entry whose guarded code is at most D.
  While a compute lowering waits for that, no clock channel starts an
  increase.

An issue drives ``reg_cmd_valid`` for one cycle, the command cycle, with
``reg_vcode = D`` and ``reg_slew`` from RAIL_CFG, and starts a timeout of
``16 × (TMO_BASE + |D − A| × TMO_CODE)`` cycles. Every issue and retry
increments n at the end of its command cycle, because the regulator cannot
answer a command in that cycle.

A ``reg_ack`` with n = 0 is unexpected: it is counted in REG_UNEXP, sets
IRQ_STATUS.UNEXP_ACK and is otherwise ignored. Any other ``reg_ack``
decrements n. If a command is in flight, A takes O and the command completes.

When the timeout expires with the command in flight and fewer than RETRIES
retries made, the same code is issued again (n incremented, the timeout
restarted, REG_RETRY counted, IRQ_STATUS.REG_RETRY set). When it expires after
the last retry, the command is abandoned: A takes min(A, O) and the rail
requests the safe point. If the abandoned command was first issued at start-up
or while the safe point was active, the rail instead takes a final fault: it
issues nothing more, STATUS.REG_FAULT is set and IRQ_STATUS.REG_FAULT is set.

The drain timer is loaded with ``16 × DRAIN`` cycles at every issue and every
acknowledge of the rail. It counts down while no command is in flight and
holds while one is, so after an abandonment the rail waits a full drain time
for late answers and for the safe target. When the timer reaches 0 with no
command in flight, n is cleared. A new code is therefore sent only when every
issue has been answered or ``16 × DRAIN`` cycles have passed since the rail's
last issue or acknowledge, with the DRAIN loaded there. DRAIN must exceed the
latest acknowledge the regulator can give, so that a late answer to a retried
command is never taken for the next one.

A commit of DRAIN takes effect at the rail's next issue or acknowledge. A
drain time already loaded keeps its value, also through a later
abandonment, so a commit while a command is unanswered never shortens the
wait for the answers to that command.

10.3 Clock channels
-------------------

Each cluster keeps its acknowledged code F, its effective code E, its VCO code
V with a known flag, and any request in flight with its code Q and effective
code Qe. The held code is max(E, Qe) while a request is in flight and E
otherwise. The wanted code is the effective code of a request for the
channel's goal T (below), which the arbiter covers in the compute target, so
that a grant whose effective code is one above it is not left waiting for a
rail that never rises.

V is unknown after an enable. While V is unknown it can be pinned at a code
p, which means that V = p or V >> k = p for some k in 1 to 3. The effective
code of a request for q is:

- ceil(V / 2\ :sup:`k`) when V is known and q = V >> k for the smallest such k
  in 0 to 3 (a hop),
- q when V is known and no such k exists (a relock),
- q when V is unknown and q ≥ 128,
- q when V is pinned at p, q ≠ p, and neither q = p >> k nor q >> k = p for
  any k in 1 to 3,
- q + 1 when V is unknown otherwise.

No hop can reach q in the third and fourth case. In the fourth, every code
strictly between p >> 1 and 2p but p itself is such a q, so the first climber
move from a pinned code is normally a relock. At the acknowledge of a
relock or of a request in the third or fourth case, V becomes q and known. At
the acknowledge of a request in the last case, V becomes pinned at q.

The table top is the ``fcode`` of the highest usable compute entry, or of
compute entry 0 when no entry is usable (section 5.3). The goal T of a channel
is its grant G, or G − 1 when G is not 0 and the effective code of G is above
the table top (at the table top with an unknown VCO code, for example). Every
channel forms its wanted code, faulted and busy ones included. The table-top lookup follows an
LL_GUARD_C commit two cycles later. A channel with no fault and an idle
handshake compares T with F:

- T < F (decrease): requested at once. A hop is used when V is known and the
  grant may hop (section 10.1), or the grant is urgent and 2T ≤ V. The channel
  then requests V >> k for the smallest k in 1 to 3 with ceil(V / 2\ :sup:`k`)
  ≤ T, or k = 3 if there is none, and relocks to T after the hop's
  acknowledge. An urgent decrease without a hop requests T and raises the
  throttle bridge (section 10.6) until the acknowledge.
- T > F (increase): requested only when its effective code is at most the
  ``fcode`` of the highest compute entry whose guarded code is at most the
  compute floor, the cluster's droop response is not active, and no compute
  lowering is ready or waiting.

The table lookups at the compute floor, at the compute target and at the
table top are pipelined over two cycles. A table write restarts all three: in
the two cycles after its access cycle no increase is requested and no compute
lowering is issued, and from the third cycle every decision uses the new
table. Tables are written only while CTRL.EN is 0, but that includes a disable
that is still settling at the safe point (section 10.5), so a write can meet
clusters that are still moving.

A commit takes effect after an epoch tick and can change LL_GUARD_C for the
cycle in which a request or command decided in the tick reaches the pins. In
the cycle of an epoch tick no increase is requested and no compute lowering
is issued. From the next cycle the lookups use the new guard.

A channel with no fault, an idle handshake and V pinned at F, outside the
safe point, in fixed or thermal-only mode, whose goal T equals F and is from 3
to 127, makes a dip: it
requests T − 1 when an increase to T with effective code T would be allowed
now, and then requests T as an increase. Both are relocks, so V is known at
the second acknowledge. The held code F + 1 is covered by the compute target,
so the dip can start once the compute rail has settled there, unless no
compute entry is usable. Goals of 1 and 2 get no dip. In cap-and-climb and
energy-efficiency modes no channel dips, because a dip would move a cluster
inside a climber pair. The climber's own moves make V known there, and a
cluster that the climber never moves keeps V pinned.

The decrease that follows a hop is a relock, so repeated hops by 3 cannot
loop when no shift fits the grant.

A request uses the hop timeout (HOP_TMO cycles) when its effective code comes
from a hop and the relock timeout (16 × RELOCK_TMO cycles) otherwise. At the
acknowledge F takes Q, E takes Qe, ``freq_req`` falls in the next cycle, and
the channel logs the transition.

The channel takes ``freq_ack`` as an acknowledge only after ``freq_ack`` has
been low in a cycle with ``freq_req`` high, so never in the first cycle of a
request, because the generator cannot answer in that cycle. A ``freq_ack``
that rises while ``freq_req`` is low or in the first cycle with ``freq_req``
high is unexpected: it is counted in CLK_UNEXP and sets IRQ_STATUS.UNEXP_ACK.
The request stays up.

When the timeout expires first, the cluster takes a clock fault: it keeps
``freq_req`` high with the same code, holds max(E, Qe), gets no new request,
and sets IRQ_STATUS.CLK_FAULT. A late acknowledge completes the request as
above. With *r* the first cycle with ``freq_req`` high, a hop request takes
the fault at the end of cycle *r* + HOP_TMO when ``freq_ack`` is low in that
cycle. An acknowledge in cycle *r* + HOP_TMO completes the request without a
fault, and one from cycle *r* + HOP_TMO + 1 is late. A FAULT_CLEAR is
remembered by a faulted channel and clears its fault once ``freq_req`` and
``freq_ack`` are both low.

10.4 Safe point
---------------

The safe point is SAFE.FCODE for every cluster and SAFE.VCODE_C and
SAFE.VCODE_U for the rails. It is entered on exhausted retries, a thermal trip,
CTRL.SAFE_REQ and disable. Entering it sets STATUS.SAFE, sets IRQ_STATUS.SAFE
(except at start-up and disable) and logs an event. The arbiter then grants
SAFE.FCODE everywhere, so the clusters fall first and the rails follow by the
rules above. A cluster with a clock fault keeps the compute rail at the level
its held code needs, and STATUS.PARTIAL_SAFE is set.

The safe point entered on exhausted retries is held until FAULT_CLEAR, the one
of CTRL.SAFE_REQ until that bit is cleared, the one of a thermal trip until
reset, and the one of a disable until the next enable.

10.5 Enable sequence
--------------------

When the controller is enabled the sequencer first waits a quiet period of
16 × QUIET cycles, and then until every ``freq_ack`` is low. It issues nothing
during the period and ignores every acknowledge, because a peer may still
finish a transfer begun before a reset. The one exception is a faulted channel
whose own request is still high: it takes its acknowledge, because this
controller started that transfer and the generator holds ``freq_ack`` until
the request falls. STATUS.QUIET is set meanwhile. The reset value of QUIET
covers the longest regulator and relock timeouts at the reset values of their
registers (section 5.4).

Once the table-top lookup has been current for 8 consecutive cycles, it
counts every cluster without a clock fault at the top
compute ``fcode`` with an unknown VCO code, and every rail at code 0, and
enters the safe point (start-up). A faulted cluster keeps its codes. Once
every cluster without a clock fault rests at its goal for SAFE.FCODE and every
rail without a final fault has acknowledged its target, STATUS.RUNNING is set
and the sequencer follows the arbiter. While no compute entry is usable no
increase can be requested, so a cluster that rests below its goal counts as
well.

STATUS.SAFE is set from reset, while disabled, during the quiet period and at
start-up, and the sequencer applies SAFE.FCODE to the grants itself in that
state. The safe point counts as held in the cycle that follows 8 consecutive
cycles in which it was reached and no table write completed. The 8 cycles
cover the arbiter latency. In that cycle the start-up enters the running
state, and RUNNING reads set from the next cycle. Every enable sets both rails
to code 0. Clusters without a clock fault are set to the table top (section
10.3) with an unknown VCO code.

Writing CTRL.EN = 0 enters the safe point and clears STATUS.RUNNING. In the
cycle in which the safe point counts as held, and from then on, the sequencer
issues nothing more and holds.
A disable during the quiet period, or before start-up has issued its first
command, returns to the disabled state at once and commands nothing, because
nothing has been commanded since the enable. A count already made stays, so
FCODE_ACK and the held codes read the table top and RAIL_STATUS reads
acknowledged codes of 0 until the next enable counts again.
An enable written before that waits for it. Acknowledges are ignored only
during the quiet period. While disabled they count as unexpected.

After reset every cluster's acknowledged, effective and held code is the reset
value of SAFE.FCODE (0x10), and its VCO code is unknown.

10.6 Throttle bridge and droop deferral
---------------------------------------

The sequencer asks the droop unit for throttle level BRIDGE_LEVEL on a cluster
from an urgent decrease request without a hop until its acknowledge
(``droop_bus.bridge_req[c]``). The droop unit's throttle pins show the higher
of its own level, the overcurrent level and the bridge level (section 11.4).

An increase for a cluster whose droop response is active waits until it ends.

10.7 Latency and timer resolution
---------------------------------

The sequencer's timers count 16-cycle ticks and never end before the time
stated. The table below gives the latencies in cycles that a testbench can
rely on.

====================================================  ==========================
From                                                  To, cycles
====================================================  ==========================
Grant change at the sequencer (a decrease)            ``freq_req`` high, 1
``freq_ack`` high                                     ``freq_req`` low, 1
Raise target at the sequencer                         ``reg_cmd_valid``, 1
Relock timeout                                        16 × RELOCK_TMO + 2 to + 17
Hop timeout                                           HOP_TMO + 1
Regulator timeout after an issue                      16 × N + 2 to 16 × N + 18
Drain after the last acknowledge or abandonment       16 × DRAIN + 2 to + 17
Quiet period                                          16 × QUIET + 1 to + 16
====================================================  ==========================

N is TMO_BASE + \|D − A\| × TMO_CODE. Increases wait until the table lookup at
the compute floor is current, 2 to 4 cycles after the floor changes and 3
cycles after the access cycle of a table write.

10.8 Events
-----------

The sequencer logs the events below as source 7 of the log. Their codes,
INDEX and DATA are given in section 15.4.

================  ==========================================================
Event             Raised when
================  ==========================================================
EV_SAFE_ENTER     The safe point is entered, and the start-up begins at the
                  end of the quiet period (sections 10.4 and 10.5)
EV_SAFE_EXIT      The safe point ends
EV_REG_FAULT      A rail takes a final fault (section 10.2)
EV_REG_RETRY      A regulator command is retried
EV_CLK_FAULT      A clock acknowledge times out (section 10.3)
EV_UNEXP_ACK      A clock or regulator acknowledge is unexpected
EV_CLK_TRANS      A clock acknowledge completes a request
================  ==========================================================

Each event has a pending slot of its own kind and, where it has one, its own
cluster or rail. The sequencer presents one event at a time and holds it until
the log takes it (section 15.4). Pending events are presented in the order of
the table, except that unexpected clock acknowledges come before unexpected
regulator acknowledges, and by ascending cluster or rail within a kind. An
event raised while its slot still holds an event that is not being presented
is dropped, and the slot keeps the older event and its data.

11 Droop response
=================

The droop unit watches the timing-margin code of each cluster and answers a
droop with a clock-stretch request, an issue-throttle level or both. It also
drives the throttle pins for the overcurrent fast path and for the
sequencer's throttle bridge. The unit runs whether or not CTRL.EN is set.
Each of the eight clusters has its own detector, hold timer, ramp timer and
event counter. The eight channels are identical and never interact, except
that they share one event port and one interrupt bit.

The rules below are written per cluster and per cycle. Cycle *k* is any
cycle, and ``m(k)`` is the registered timing-margin code in cycle *k*, which is
the ``tmargin`` pin value of cycle *k* − 1. A configuration value named with
``(k)`` is the active value that the unit sees in cycle *k*. After a commit the
unit sees the new values from the cycle after the epoch boundary (section 6),
so an output that is registered from them follows one cycle later again.

11.1 Detection and hold
-----------------------

Each cluster keeps a droop state ``A``, which is 0 after reset. The pin is
ignored while ``rst_n`` is low, so ``m`` is 63 in the first cycle after reset.
Droop starts in cycle *k* when

``start(k) = !A(k) && m(k) < DROOP_THRESH(k)``

and ends in cycle *k* when

``end(k) = A(k) && m(k) ≥ DROOP_THRESH(k) + DROOP_HYST(k) && n(k) ≥ H``.

The sum DROOP_THRESH + DROOP_HYST is formed in 7 bits, so a sum above 63 is
never reached and such a droop does not end until a commit lowers it. ``n(k)``
is the number of consecutive cycles, up to and including *k*, in which ``A``
has been 1. ``H`` is the DROOP_HOLD seen in the cycle of the start. A later
change of DROOP_HOLD applies to the next droop. The state follows

``A(k+1) = start(k) || (A(k) && !end(k))``.

Droop therefore lasts at least max(1, DROOP_HOLD) cycles. A code that falls
below the threshold again while droop is active neither restarts nor extends
the hold. An end is always followed by at least one cycle with ``A`` low, so
a code that stays below the threshold cannot end a droop.

11.2 Stretch
------------

The stretch request is registered:

``stretch_req(k+1) = A(k+1) && DROOP_STRETCH(k)``.

A code below the threshold at the pin in cycle *t* raises ``stretch_req`` in
cycle *t* + 2. This is the only stretch source, so every crossing is answered
within the 4-cycle bound of the requirements with two cycles to spare.

11.3 Droop throttle level and ramp
----------------------------------

Each cluster keeps a droop level ``D`` (3 bits) and a ramp timer ``r``, both 0
after reset. ``R`` is DROOP_RAMP, where 0 acts as 1. In every cycle *k* the
first matching row of the table below sets ``D(k+1)`` and ``r(k+1)``.

================================================  ===============  ===============
Condition in cycle *k*                            ``D(k+1)``       ``r(k+1)``
================================================  ===============  ===============
DROOP_THROTTLE(k) = 0                             0                0
``A(k+1)`` = 1                                    DROOP_LEVEL(k)   0
``end(k)``                                        ``D(k)``         R(k)
``D(k)`` > 0 and ``r(k)`` ≤ 1                     ``D(k)`` − 1     R(k)
``D(k)`` > 0                                      ``D(k)``         ``r(k)`` − 1
otherwise                                         0                0
================================================  ===============  ===============

After an end in cycle *k*, the level that droop held is kept for R cycles
(*k* + 1 to *k* + R), then each lower level for R cycles, and the level is 0
from cycle *k* + 1 + ``D(k)`` × R. A DROOP_RAMP change takes effect at the
next level step, because the interval under way keeps its count. A new droop
during the ramp sets the level back to DROOP_LEVEL at once and abandons the
ramp.

11.4 Throttle merge
-------------------

The throttle pins are registered and show the highest of three sources:

``throttle_level(k+1) = max(D(k+1), O(k), B(k))``

where ``O(k)`` is OC_LEVEL(k) while the registered compute overcurrent alert
is high in cycle *k*, else 0, and ``B(k)`` is the QUIET.BRIDGE_LEVEL of cycle
*k* while the sequencer's bridge request for the cluster is high in cycle *k*,
else 0. The registered alert follows the ``oc_alert[0]`` pin by one cycle
(section 8.3), so an alert at the pin in cycle *t* sets all eight clusters'
pins to at least OC_LEVEL in cycle *t* + 2, and its fall releases them in
cycle *t* + 2 as well. Neither OC_LEVEL nor the bridge level depends on the
MODE droop bits. The uncore alert does not reach the throttle.

The bridge request rises and falls with ``freq_req`` of an urgent decrease
made without a hop (section 10.6). The pins show BRIDGE_LEVEL from the second
cycle with ``freq_req`` high through the first cycle with ``freq_req`` low.

11.5 Configuration changes during droop
---------------------------------------

Every rule above reads the active configuration of the cycle it is applied
in, so a commit while a droop is active has the effects below. Each takes
effect in the second cycle after the epoch boundary.

=========================================  =============================================
Change at the commit                       Effect while droop is active or ramping
=========================================  =============================================
DROOP_STRETCH 1 to 0                       ``stretch_req`` falls, droop stays active
DROOP_STRETCH 0 to 1                       ``stretch_req`` rises if droop is active
DROOP_THROTTLE 1 to 0                      The droop level drops to 0 and any ramp ends
DROOP_THROTTLE 0 to 1                      The level jumps to DROOP_LEVEL if droop is
                                           active; a droop that has already ended does
                                           not ramp
DROOP_LEVEL                                Followed at once while droop is active; a
                                           ramp under way continues from its level
DROOP_THRESH, DROOP_HYST                   Used by the next compare; droop can start or
                                           end in the first cycle that sees them
DROOP_HOLD                                 Applies to the next droop
DROOP_RAMP                                 Applies from the next level step
OC_LEVEL, BRIDGE_LEVEL                     Used by the next merge
=========================================  =============================================

11.6 Sequencer deferral
-----------------------

``droop_bus.droop_active[c]`` is ``A(k)``. The sequencer does not start a
frequency increase for a cluster while it is high (section 10.3). Decreases,
hops and the safe point are not affected. The deferral does not depend on the
MODE droop bits, so a droop that is only counted also holds back increases.

11.7 Counters, status, interrupt and events
-------------------------------------------

Detection, counting, the interrupt and the events run whatever the MODE droop
bits are. The outputs are listed in the table below.

=====================  ==================================================================
Output                 Rule
=====================  ==================================================================
DROOP_COUNT0..3        The count of cluster *c* increments at each ``start(k)`` and
                       reads the new value from cycle *k* + 1. It saturates at 0xFFFF.
DROOP_STATUS           [7:0] is ``A``, [15:8] is ``stretch_req`` as at the pins
THROTTLE               [3c+2:3c] is ``throttle_level[c]`` as at the pins
IRQ_STATUS.DROOP       Set at the edge that ends cycle *k* + 1 when any cluster has
                       ``start(k)``, so it reads set from cycle *k* + 2
EV_DROOP               One event per start (section 15.4)
=====================  ==================================================================

The unit presents at most one event per cycle. A start in cycle *k* makes the
cluster a candidate in cycle *k*. Each cycle the lowest-numbered candidate
among the pending clusters and the clusters starting in that cycle is sent,
and the event is valid in the next cycle. Its data is the cluster's count as
updated in the cycle it is chosen. The others stay pending. A cluster that
starts again while its event is still pending keeps one pending event, so
its data then shows the later count, and the gap in the counts shows the
merge. No other event is lost.

11.8 Latency
------------

The table below gives the latencies at the pins for a code or alert at the
pin in cycle *t*, with every condition of sections 11.1 to 11.4 met.

=============================================  ============================
Event at the pins in cycle *t*                 First cycle of the answer
=============================================  ============================
``tmargin`` below DROOP_THRESH                 ``stretch_req``, throttle,
                                               DROOP_STATUS, DROOP_COUNT
                                               and EV_DROOP at *t* + 2
                                               (event at *t* + 2 when no
                                               other cluster is pending)
Same                                           IRQ_STATUS.DROOP reads set
                                               at *t* + 3
``tmargin`` at or above THRESH + HYST, hold    ``stretch_req`` and
elapsed                                        DROOP_STATUS low at *t* + 2,
                                               throttle steps down at
                                               *t* + 2 + R
``oc_alert[0]`` rises or falls                 Throttle pins at *t* + 2
Bridge request rises or falls (cycle *y*)      Throttle pins at *y* + 1
=============================================  ============================

Every answer of the unit therefore reaches the pins within 2 cycles, against
the 4-cycle bound for droop and overcurrent.

11.9 Same-cycle meetings
------------------------

The table below gives the outcome where two inputs of a cluster meet in one
cycle.

====================================================  ==========================================
Meeting in cycle *k*                                  Outcome
====================================================  ==========================================
``end(k)`` and the code below the threshold           Not possible: the end needs the code at or
                                                      above DROOP_THRESH
Droop start while the droop level ramps               The level returns to DROOP_LEVEL
Droop start and the overcurrent alert                 The pins show the higher level
Droop, the overcurrent alert and the bridge request   The pins show the highest of the three
Droop start in several clusters                       Each counts; events in cluster order
Commit in the cycle of a droop start                  The start uses the old values, the next
                                                      cycle the new ones (section 11.5)
Reset                                                 Every state, counter and pending event is
                                                      cleared, and the pins read 0 from the cycle
                                                      after the first cycle with ``rst_n`` low
====================================================  ==========================================

Note that a droop during a divider hop is handled like any other droop. The
stretch and the throttle act on the cluster's clock and issue rate and not on
the clock handshake, so a hop or relock under way completes as usual. Only a
new frequency increase waits for the droop to end.

12 Thermal
==========

The thermal unit takes the sixteen sensor codes, forms the temperature of
nine zones (zone *c* for cluster *c*, zone 8 for the uncore), lowers each
zone's frequency ceiling while the zone is hot, and raises the emergency trip.
It runs whether or not CTRL.EN is set. Sensor capture, staleness and the trip
act in the cycle of each sample. The zone temperatures and the ceilings are
evaluated once per µs.

In the rules below, *v* is the cycle of a sensor's ``therm_valid``, *T* the
cycle of a µs tick and *E* = *T* + 2 the evaluation cycle that follows it,
since the zone maximum is a compare tree of two pipeline stages. A
configuration value is the active value that the unit sees in the cycle
named. After a commit the unit sees the new values from the cycle after the
epoch boundary (section 6).

12.1 Sensors and staleness
--------------------------

In each cycle *v* with ``therm_valid[s]`` high, sensor *s* takes
``therm_code[s]`` and is fresh from cycle *v* + 1. Its age, a count of µs
ticks, restarts at 0. A sample in a tick cycle counts as newer than the tick,
so the tick does not count.

Each µs tick without a sample of the sensor in the same cycle increments the
age of a fresh sensor, which saturates at 255. The sensor becomes stale in
the cycle after the tick at which its age reaches or passes N, where N is
SENSOR_STALE_US and 0 acts as 1. A stale sensor keeps its last code and is
fresh again from the cycle after its next sample. Every sensor is stale after
reset. THERM_STATUS[31:16] shows the stale flags.

12.2 Zones
----------

Register ZONE_MAP\ *s* places sensor *s* in zone ZONE (0 to 8). The codes 9 to 15 place it
in no zone, and such a sensor takes no part in any zone or in the trip, but
its staleness is still tracked. A zone with at least one sensor is
*monitored*. The snapshot of a µs tick in cycle *T* uses the zone map of
cycle *T*, and the trip uses the map of the cycle that counts the sample.

At each µs tick *T* the unit takes a snapshot of every zone. The snapshot
uses the codes and stale flags of cycle *T*, so it includes every sample
whose valid was in cycle *T* − 1 or earlier, and a sensor that becomes stale
at this tick still counts as fresh.

=====================  ==================================================================
Zone value             Rule at the snapshot
=====================  ==================================================================
Temperature            The highest code of the fresh sensors of the zone. A zone with no
                       fresh sensor keeps its previous temperature (0 after reset).
Stale                  The zone is monitored and none of its sensors is fresh
=====================  ==================================================================

ZONE_TEMP0..8 show the temperature in [9:0] and the stale flag in [16] from
cycle *T* + 2. The zone temperatures are also given to the power proxy. An
unmonitored zone reads stale 0.

12.3 Zone throttle
------------------

Each zone keeps a throttle flag, a ceiling, a step count and the direction
of its last evaluation. An idle zone has ceiling 255 and throttle flag 0,
which is also the state after reset. In cycle *E* every zone is evaluated
with the snapshot of *T* and the configuration of *E*. The symbols below are
used.

=============  ==============================================================
Symbol         Meaning
=============  ==============================================================
θ              The zone's temperature
Th             THERM_THRESH of the zone
S              STEP_CODES, 0 acts as 1
U              STEP_US, 0 acts as 1
F              THERM_FLOOR
b              The base code: FCODE_ACK of cluster *z* in cycle *E*, and for
               zone 8 the highest FCODE_ACK over the eight clusters
hot            θ > Th
cool           θ + THERM_HYST < Th, formed without overflow
=============  ==============================================================

A monitored zone enters throttling in cycle *E* when it is idle and either
stale or hot. An unmonitored zone never enters, even while it holds a
temperature above its threshold. A stale entry sets the ceiling to F and
sets the zone's stale hold. A hot entry sets it to max(F, b − S), with b − S
taken as 0 when S > b. An entry restarts the step count at 0 and sets the
direction to fall (or to none for a stale entry).

A throttling zone takes the first matching row below.

=================================  ==================================================
Condition in cycle *E*             Action
=================================  ==================================================
Not monitored                      Release: ceiling 255, throttle flag 0
Stale                              Ceiling F, step count 0, direction none, stale
                                   hold set
Stale hold set and not hot         Release: ceiling 255, throttle flag 0, stale hold
                                   cleared
Hot                                Direction fall, step counted, stale hold cleared
Cool                               Direction rise, step counted
Neither                            Ceiling held, step count 0, direction none
=================================  ==================================================

A counted step works as follows. The count becomes count + 1 if the direction
of the previous evaluation was the same, and 1 otherwise. When it reaches U,
the step is taken and the count restarts at 0. A fall sets the ceiling to
max(F, ceiling − S) with the difference taken as 0 below 0. A rise releases
the zone (ceiling 255, throttle flag 0) when ceiling + S > 255 and otherwise
sets the ceiling to max(F, ceiling + S). In every evaluation in which a
throttling zone is not released, its ceiling is also raised to F if it is
below F, so that a commit of a higher floor takes effect at the next µs.

With the temperature above the threshold throughout, the ceiling therefore
falls S codes at entry and then S codes every U µs. Below the threshold
minus the hysteresis it rises S codes every U µs and releases at the first
rise past 255. Between the two the ceiling holds and the step count
restarts. A stale zone is held at F. Once a sensor is fresh again, the zone
follows the same rules from F.

A stale hold is a fail-safe for missing information and not a thermal
response, so it ends in the first evaluation that finds a fresh sensor in the
zone. The zone then releases at once unless it is hot, in which case it goes
on falling from F as above. Every monitored zone is stale after reset, so it
is held at F from the first µs until its first sample, and released at the
evaluation after that unless it is hot. The stale hold is cleared at every
release and is 0 after reset.

12.4 Cluster ceiling
--------------------

The thermal ceiling of cluster *c* is the lower of the ceilings of zone *c*
and zone 8, so the uncore zone limits every cluster. It is given to the
arbiter and the climber and shown in THERM_CEIL0..1 from cycle *E* + 1.
THERM_STATUS[8:0] shows the throttle flags from cycle *E* + 1. While a zone
throttles, its ceiling is never below the THERM_FLOOR of its last
evaluation.

12.5 Trip
---------

Each sensor counts its consecutive samples at or above TRIP (4 bits,
saturating at 15). A sample taken in cycle *v* is counted in cycle *v* + 1 with
the configuration of that cycle, as follows.

==================================================  ========================
Sample in cycle *v*                                 Count
==================================================  ========================
Sensor in no zone                                   0
Code below TRIP                                     0
Code at or above TRIP, sensor stale in cycle *v*    1
Code at or above TRIP, sensor fresh in cycle *v*    count + 1
==================================================  ========================

A sensor that goes stale between two samples therefore starts a new run. The
trip is raised when a sample brings the count to at least TRIP_COUNT, where 0
acts as 1. From cycle *v* + 2 ``emergency_shutdown`` is high, STATUS.TRIP is
set and the sequencer is sent to its safe point with divider hops allowed
(sections 10.1 and 10.4). All three hold until reset, since nothing else
clears the trip. The zone throttle keeps running after a trip. A change of
TRIP or TRIP_COUNT does not clear the counts.

12.6 Interrupts and events
--------------------------

The interrupts are pulses from registers, as listed below.

====================  ================================================================
Bit                   Set
====================  ================================================================
THERM_THROT (10)      At the edge that ends cycle *E* + 1 when any zone enters
                      throttling in cycle *E*, so it reads set from *E* + 2
THERM_TRIP (9)        At the edge that ends cycle *v* + 2 of the sample that trips,
                      so it reads set from *v* + 3
====================  ================================================================

The events are raised as the table below gives. Their codes, INDEX and DATA
are given in section 15.4.

=====================  ========================================================
Event                  Raised when
=====================  ========================================================
EV_THERM_TRIP          The trip is raised, once after reset
EV_THERM_STALE         A monitored zone becomes stale at a snapshot
EV_THERM_THROTTLE      A zone enters throttling
EV_THERM_RELEASE       A zone is released, also at the release that ends a
                       stale hold
=====================  ========================================================

The unit presents at most one event per cycle. Events raised in the same
cycle wait in pending slots and are sent in the order: trip, then zone 0 to
zone 8, and within a zone stale, throttle, release. A new event is sent in
the cycle after it is raised when no slot of higher order is pending. The
trip is raised in cycle *v* + 1 and the zone events in cycle *E*. A zone
raises at most two events per µs (a stale entry raises stale and throttle),
so at most 19 events wait at once, and all of them are sent before the next
snapshot changes their data, even at the shortest µs of 20 cycles. No event
is lost. The data of a zone event is read when it is sent, and it is the
value set in the evaluation that raised it.

12.7 Latency
------------

The table below gives the first cycle of each output.

==========================================  ==================================
Input                                       Output
==========================================  ==================================
``therm_valid`` in cycle *v*                Sensor fresh in THERM_STATUS at
                                            *v* + 1
Tripping sample in cycle *v*                ``emergency_shutdown``,
                                            STATUS.TRIP and EV_THERM_TRIP at
                                            *v* + 2, IRQ_STATUS.THERM_TRIP at
                                            *v* + 3
µs tick *N* without a sample                Sensor stale at the next cycle
µs tick in cycle *T*                        ZONE_TEMP at *T* + 2, ceilings,
                                            THERM_CEIL and throttle flags at
                                            *T* + 3, IRQ_STATUS.THERM_THROT
                                            at *T* + 4
==========================================  ==================================

12.8 Same-cycle meetings
------------------------

The table below gives the outcome where two inputs meet in one cycle.

====================================================  ==========================================
Meeting                                               Outcome
====================================================  ==========================================
A sample in a µs tick cycle                           The sensor stays fresh and its age
                                                      restarts. The code joins the snapshot of
                                                      the next tick.
A sensor goes stale at the tick of a snapshot         It counts as fresh in that snapshot and
                                                      as stale in the next
A zone becomes stale in an evaluation where a step    The stale rule wins: ceiling F, step
is due                                                count 0
A zone is both stale and idle                         Stale entry: stale event, then throttle
                                                      event, interrupt
Trip and an overcurrent alert in the same cycle, or   Independent. The trip latches and
a few cycles apart                                    reaches the pins at *v* + 2, and the
                                                      alert throttles every cluster from two
                                                      cycles after its pin (section 11.4).
                                                      Both interrupts are set, and each unit
                                                      logs its own event. The safe point of the
                                                      trip uses divider hops, as the
                                                      overcurrent ceiling does.
Tripping sample in an evaluation cycle                The trip event is sent first
Two sensors trip in the same cycle                    One trip, one event, lowest sensor
Commit in cycle *E* or between *v* and *v* + 1        The evaluation and the count use the
                                                      values seen in their own cycle
Trip while the controller is disabled                 ``emergency_shutdown`` rises. The
                                                      sequencer keeps the trip, so the safe
                                                      point holds from the next enable until
                                                      reset (section 10.4).
Reset                                                 Every state is cleared, every sensor is
                                                      stale, ``emergency_shutdown`` is low from
                                                      the cycle after the first cycle with
                                                      ``rst_n`` low
====================================================  ==========================================

12.9 Thermal-only mode
----------------------

In thermal-only mode the arbiter grants each cluster the lower of FMAX and
its protective ceilings without the limiter ceiling (section 10.1), and the
limiter's ceiling is inactive (section 9.4). The
thermal ceiling then sets the operating point on its own, and this unit
behaves exactly as in the other modes.

13 Power proxy
==============

The proxy estimates the power of each cluster once per µs from its activity
counts, the compute-rail voltage, the cluster's zone temperature and the
leakage table. The compute-rail estimate is the sum of the eight cluster
estimates plus BASE_POWER. A calibration scale, trimmed against the measured
compute-rail power while the compute telemetry is fresh, multiplies every
cluster estimate. The limiter takes the rail estimate in place of the
measured compute power while the compute rail is stale (section 9.1), and the
climber and the log take the cluster estimates. On the climber's request the
proxy also forms two rail estimates at given compute voltage codes, which the
climber uses to price a step across a V/F entry (section 13.7).

The proxy runs whether or not CTRL.EN is set. All products are made on one
16 × 16 multiplier, in a fixed schedule called a round that each µs tick
starts. Every value below is unsigned and every right shift truncates, unless
stated otherwise.

13.1 Capture
------------

Each cluster has a capture bank that holds one batch of sixteen counts and a
pending flag. In a cycle with ``act_valid[c]`` high, the bank of cluster *c*
takes ``act_count[c]`` and the pending flag is set. The bank and the flag are
0 after reset.

A round takes the batch of cluster *c* in its take cycle, T + 5 + 16c
(section 13.2). If the pending flag is set there, the batch starts: the round
uses the bank as it was before that cycle, and the pending flag clears. If the
flag is clear, the cluster keeps the dynamic term of its last batch. A batch
is therefore pending from the cycle after its ``act_valid`` to the take cycle
that starts it.

An ``act_valid[c]`` while the pending flag of cluster *c* is set, in any cycle
other than a take cycle of *c*, is an overrun. The new batch replaces the
pending one, and the overrun is counted (section 13.6). An ``act_valid[c]`` in
the take cycle of *c* is not an overrun. The old batch starts, and the new one
is pending for the next round.

13.2 Round
----------

A µs tick in cycle T starts a round when no round is running. A tick that
arrives while a round is running is ignored by the proxy. A round runs from T
to T + 209, or to T + 369 when it forms rail estimates (section 13.7), so
every tick starts a round when CYCLES_PER_US is at least 370. With fewer
cycles a round that forms estimates hides the ticks that fall before its end.

In cycle T the round takes a snapshot of the inputs below. Nothing else is
sampled at the tick.

========================  =====================================================
Snapshot                  Source in cycle T
========================  =====================================================
``s``                     Compute stale flag, ``telem.stale[0]``
``vm``                    Compute median voltage, ``telem.v_med[0]``
``va``, ``vo``            Compute codes ``dvfs.vcode_ack[0]`` and
                          ``dvfs.vcode_out[0]``
``t[c]``                  Zone temperature of cluster *c*,
                          ``therm.zone_temp[c]``, *c* = 0 to 7
========================  =====================================================

The clusters are visited in index order, 0 to 7, once in every round. The
table below gives the cycle of each step, with T the cycle of the tick, *c*
the cluster and *k* the count index. A configuration field or table entry is
read in the cycle of the step that uses it, so a commit or a table write takes
effect at the next such step.

=====================  ==================================================  ===========================
Cycle                  Step                                                Configuration read
=====================  ==================================================  ===========================
T                      Snapshot
T + 1                  Scale clamp (section 13.4)                          SCALE_MIN, SCALE_MAX
T + 2                  Status flags                                        SCALE_MIN, SCALE_MAX
T + 1                  Voltage map product                                 VMAP_SLOPE
T + 4                  Voltage ``v``                                       VMAP_OFFSET
T + 5                  Voltage leakage point                               LEAK_V_BASE, LEAK_V_SHIFT
T + 5 + 16c            Take of cluster *c*
T + 6 + 16c + k        Product of count *k* and weight *k*                 ACT_WEIGHTk
T + 25 + 16c           Dynamic term ``D[c]`` (taken clusters only)         DYN_SHIFT
T + 132 + 8c           Temperature leakage point of cluster *c*            LEAK_T_BASE, LEAK_T_SHIFT
T + 133 + 8c           Leakage entries of cluster *c*                      LEAK0..63
T + 148                Rail sum starts                                     BASE_POWER
T + 148 + 8c           ``cluster_valid[c]``, new ``cluster_pwr[c]``
T + 206                ``rail_est_valid``, new ``rail_est``, M taken       CAL_DEAD
T + 208                Calibration step and due flag formed                CAL_STEP, CAL_US
T + 209                Scale, calibration count                            SCALE_MIN, SCALE_MAX
T + 210                Status flags                                        SCALE_MIN, SCALE_MAX
=====================  ==================================================  ===========================

13.3 Arithmetic
---------------

**Voltage.** The round uses one 12-bit voltage ``v``. While the round is
fresh (``s`` = 0) it is ``vm``. While it is stale,

``v = min(4095, VMAP_OFFSET + ((max(va, vo) × VMAP_SLOPE) >> 8))``.

``vcode_out`` holds the code of the last command issued, in flight or not,
and equals the acknowledged code once a command completes. The higher of the
two is taken whether or not the command is still in flight, so that a raise
abandoned after its last retry still counts at its commanded code, because
the regulator may have reached it.

**Dynamic term.** For a taken batch ``a[0..15]`` of cluster *c*, with
``w[k]`` = ACT_WEIGHTk,

``A = Σ w[k] × a[k]`` (36 bits, exact), ``D[c] = min(65535, A >> DYN_SHIFT)``.

``D[c]`` is kept until the next batch of the cluster is taken, and is 0 after
reset. A cluster that has had no batch since reset is therefore estimated at
its leakage alone. Every round then forms

``Q = ((v << 4) × (v << 4)) >> 16``, ``P[c] = (D[c] × Q) >> 16``.

**Leakage.** The table has points at voltage LEAK_V_BASE + i ×
2\ :sup:`LEAK_V_SHIFT` and temperature LEAK_T_BASE + j ×
2\ :sup:`LEAK_T_SHIFT`, *i* and *j* from 0 to 7, with entry LEAK(8i + j). A
value *x* (``v``, or ``t[c]``) is placed against its grid (base *b*, shift
*h*) as a point index *p* and an 8-bit fraction *f*:

- *x* < *b*: *p* = 0, *f* = 0,
- otherwise, with *d* = *x* − *b* and *q* = *d* >> *h*: if *q* ≥ 7, *p* = 7
  and *f* = 0, else *p* = *q* and *f* = ((*d* << 8) >> *h*) mod 256.

With (*i*, *fv*) from ``v``, (*j*, *ft*) from ``t[c]``, *i1* = min(*i* + 1, 7)
and *j1* = min(*j* + 1, 7), the leakage is

``La = lerp(LEAK(8i + j), LEAK(8i + j1), ft)``,
``Lb = lerp(LEAK(8·i1 + j), LEAK(8·i1 + j1), ft)``,
``L[c] = lerp(La, Lb, fv)``,

where ``lerp(a, b, f)`` is ``a + (((b − a) × f) >> 8)`` when b ≥ a and
``a − (((a − b) × f) >> 8)`` otherwise. Each interpolation truncates toward
its first point, so every value stays within 16 bits. Values beyond both ends
of a grid take the end point exactly.

**Cluster estimate.** With ``scale`` the calibration scale (Q2.14) after the
clamp of cycle T + 1,

``C[c] = min(2^18 − 1, ((P[c] + L[c]) × scale) >> 14)``,

where the 17-bit sum and the product are exact.

**Rail estimate.**

``R = min(2^18 − 1, BASE_POWER + Σ C[c])``,

with the sum exact before the saturation.

13.4 Calibration
----------------

The scale is 0x4000 (1.0) after reset. An enable or a disable leaves it
unchanged. The scale is written in two cycles of every round. In the cycle
after each write, the status flags are formed from the new scale and the
bounds read in that cycle, ``at_min`` = (scale = SCALE_MIN) and ``at_max`` =
(scale = SCALE_MAX), and they read the new values from the cycle after that
(T + 3 and T + 211).

- In T + 1 the scale is clamped, ``scale ← min(max(scale, SCALE_MIN),
  SCALE_MAX)``. SCALE_MAX wins when the range is empty. This step only changes
  the scale after a commit of new bounds.
- In T + 209 the scale takes the calibration step when one is due, and holds
  otherwise.

A round is fresh when its snapshot ``s`` is 0. The calibration count *n* (16
bits, 0 after reset) is updated in T + 209 of every round, from the due flag
formed in T + 208:

- a stale round sets *n* to 0, and no step is made,
- a fresh round with *n* + 1 ≥ N makes the step and sets *n* to 0, where N is
  CAL_US and 0 acts as 1,
- any other fresh round sets *n* to *n* + 1.

A commit does not restart the count. A new CAL_US applies from the next
T + 208, so a count already at or past the new N − 1 makes the step at the
end of the next fresh round. The first step after reset, or after the compute
rail turns fresh, comes at the end of the N-th fresh round.

The step compares the round's rail estimate R with M, the value of
``telem.rail_pwr[0]`` in cycle T + 206. This is the compute power of the
telemetry power valid that follows the round's own tick (T + 5, section 8.4),
so M and R belong to the same µs snapshot.

================================  ================================================
Condition                         New scale
================================  ================================================
M > R + CAL_DEAD                  min(max(scale + CAL_STEP, SCALE_MIN), SCALE_MAX)
M + CAL_DEAD < R                  min(max(scale − CAL_STEP, SCALE_MIN), SCALE_MAX)
otherwise                         scale
================================  ================================================

The sums are exact and ``scale − CAL_STEP`` may be negative, in which case the
result is SCALE_MIN. Calibration is frozen while the compute rail is stale,
and PROXY_STATUS.CAL_FROZEN shows the snapshot ``s`` of the latest round (1
after reset).

13.5 Outputs
------------

Every round recomputes all eight cluster estimates, whether or not a batch
was taken for the cluster. The link signals below are registered and hold
their values between updates. The climber samples every cluster estimate and the rail estimate in the cycle
of ``rail_est_valid``, when all eight cluster estimates of the same round are
in place.

==========================  =====  =================================================
Signal                      Width  Value
==========================  =====  =================================================
``cluster_valid[c]``        1      High for one cycle, T + 148 + 8c
``cluster_pwr[c]``          18     ``C[c]`` of the latest round, from T + 148 + 8c
``rail_est_valid``          1      High for one cycle, T + 206
``rail_est``                18     R of the latest round, from T + 206
``scale``                   16     Calibration scale
``cal_frozen``              1      Snapshot ``s`` of the latest round
``scale_at_min``            1      ``at_min``
``scale_at_max``            1      ``at_max``
``est_valid``               1      High for one cycle, T + 372 (section 13.7)
``est_rail[p]``             18     ``E(u)`` for the code of pass *p* of the latest
                                   answer, from T + 372
==========================  =====  =================================================

Every estimate is 0 after reset, until the first round replaces it. The
registers below show the same values.

=================  ========  ==================================================
Register           Offset    Fields
=================  ========  ==================================================
PROXY_RAIL         0x084     [17:0] ``rail_est``
PROXY_SCALE        0x088     [15:0] ``scale``
PROXY_STATUS       0x0EC     [0] CAL_FROZEN, [1] SCALE_AT_MIN, [2] SCALE_AT_MAX
OVERRUN            0x0E0     [15:0] overruns, all clusters
PROXY_CLUSTER0..7  0x700     [17:0] ``cluster_pwr[c]`` at 0x700 + 4c
=================  ========  ==================================================

13.6 Overrun and events
-----------------------

For overruns in cycle *k*, the OVERRUN counter adds the number of clusters
that overran in that cycle, saturating at 0xFFFF, and reads the new value from
cycle *k* + 1. IRQ_STATUS.ACT_OVERRUN is set at the edge that ends *k* + 1.

The proxy logs EV_OVERRUN and EV_CAL_BOUND (source 2, section 15.4) and
presents at most one event per cycle. An overrun in cycle *k* is presented in
*k* + 1, and a bound event in the third cycle after its scale write (T + 4 or
T + 212).

EV_CAL_BOUND is logged when the flag update that follows a scale write sets
``at_min`` or ``at_max`` while it was clear. A scale held at a bound logs
nothing more. When an
EV_CAL_BOUND event and an overrun are due in the same cycle, the bound event
is presented, and the overrun follows in the next cycle, merged into one
EV_OVERRUN event with any overrun of that next cycle.

13.7 Rail estimates
-------------------

The climber requests estimates with a one-cycle ``est_req`` and two compute
voltage codes, ``est_vcode[0]`` and ``est_vcode[1]``. The proxy answers with a
one-cycle ``est_valid`` and two 18-bit estimates, ``est_rail[0]`` and
``est_rail[1]``, one for each code. The estimates are formed after the last
step of a round, in multiplier slots that the round leaves free, from that
round's dynamic terms ``D[c]`` and temperatures ``t[c]``. For each code *u*
the arithmetic is that of section 13.3 with the stale-path voltage at *u*,

``v(u) = min(4095, VMAP_OFFSET + ((u × VMAP_SLOPE) >> 8))``,

whether the round is fresh or stale. ``Q``, ``P[c]``, the leakage point of
``v(u)``, ``L[c]`` and ``C[c]`` follow as in section 13.3, and the estimate is

``E(u) = min(2^18 − 1, BASE_POWER + Σ C[c])``.

The scale is the one in force after T + 209 of the same round, so the
estimates include that round's calibration step, if it made one. The round's own outputs are not
changed, and ``cluster_valid`` and ``rail_est_valid`` do not pulse for the
estimates.

A request is pending from the cycle after ``est_req``. A round that finds a
request pending in its cycle T + 209 forms the estimates in two passes, for
``est_vcode[0]`` and then ``est_vcode[1]``, with the codes of the latest
request before T + 209. Pass *p* starts in cycle U = T + 210 + 80p and reads
its configuration as given below, with *c* the cluster.

=====================  ==================================================  ===========================
Cycle                  Step                                                Configuration read
=====================  ==================================================  ===========================
U                      Voltage map product of the pass's code              VMAP_SLOPE
U + 3                  Voltage ``v(u)``                                    VMAP_OFFSET
U + 4                  Voltage leakage point                               LEAK_V_BASE, LEAK_V_SHIFT
U + 8 + 8c             Temperature leakage point of cluster *c*            LEAK_T_BASE, LEAK_T_SHIFT
U + 9 + 8c             Leakage entries of cluster *c*                      LEAK0..63
U + 24                 Estimate sum starts                                 BASE_POWER
=====================  ==================================================  ===========================

``est_valid`` is high in cycle T + 372, and ``est_rail[0]`` and
``est_rail[1]`` change together in that cycle and hold until the next
answer. With every tick starting a round (CYCLES_PER_US = C ≥ 370), a request
is answered within C + 163 cycles, which is 563 cycles (1.41 µs) at the
reset value of 400. The two passes take 84 products and the round 170 at
most, so the multiplier makes at most 254 products in a µs.

The rules below settle a request that meets other activity.

- A request while one is pending replaces its codes, and one answer serves
  both.
- A request in T + 209, or in a later cycle of a round that is forming
  estimates, is pending for the next round. The passes in progress keep their
  codes.
- Stale telemetry does not change the estimates, which always take the
  stale-path voltage, and does not delay them. The round's calibration is
  frozen as usual, so the scale is unchanged.
- The estimates do not depend on CTRL.EN. A pending request is kept over an
  enable or a disable and is answered as usual.
- A reset drops a pending request and any passes in progress. ``est_valid``
  is low and both estimates are 0 after reset, and a request in the first
  cycle after reset is taken.

13.8 Same-cycle meetings
------------------------

The table below gives the outcome wherever two requests meet on the proxy's
state in one cycle.

==================================================  ==============================================
Meeting                                             Outcome
==================================================  ==============================================
``act_valid[c]`` in the take cycle of *c*           The old batch starts, the new one is pending,
                                                    no overrun
``act_valid[c]`` with a batch pending, in a µs      Overrun, the new batch replaces it
tick cycle or any other cycle but the take
Overruns of several clusters in one cycle           Counted each, one event with their mask
µs tick while a round is running                    Ignored, no snapshot, no round
Stale change in T + 209, or anywhere in a round     No effect on that round, which uses ``s``
Commit in a running round (a skipped tick)          Later steps of the round read the new values
Table write while disabled, in a running round      Later steps of the round read the new entries
EV_CAL_BOUND and an overrun due in one cycle        Bound event first, overrun event one cycle
                                                    later
``est_req`` in T + 208                              Served by this round
``est_req`` in T + 209, with a request pending      The pending codes are used in this round, the
                                                    new request is pending for the next round
µs tick while rail estimates are being formed       Ignored, as in a running round
Commit or table write while rail estimates are      Later steps of the passes read the new values
being formed
W1C of ACT_OVERRUN as an overrun sets it            The bit stays set (section 6)
==================================================  ==============================================

13.9 Reset
----------

Every capture bank, pending flag and dynamic term, every estimate, the
calibration count, the status flags, the event port and the OVERRUN counter
are 0 after reset. The scale is 0x4000 and CAL_FROZEN is 1. No round is
running and no rail estimate request is pending, and the first µs tick after
reset starts the first round.

14 Climber
==========

The climber searches for the frequency codes that give the most throughput
under the power cap (cap-and-climb mode) or the most throughput per watt
(energy-efficiency mode). It keeps a base code per cluster and perturbs all
eight clusters at once with a pseudo-random sign pattern, in pairs of a +
epoch and a − epoch. Its requests enter the arbiter as the mode request
(section 10.1), so every ceiling still applies to the grants.

The shared compute rail shapes the search. Every pair runs at one V/F entry of
the compute table, so the two halves measure each cluster's own throughput and
power gradients at one rail voltage. Each cluster then steps on the sign of its
own gradients. A step that would take the rail into another entry is a
crossing, decided from two rail estimates that the proxy forms at the two
voltage codes. Every step up must fit a power budget taken from the present
power and the window limits, so the climber never drives a window over its
limit by its own steps.

All products are made on one 16 × 16 unsigned multiplier, one product per
cycle, and there is no divider. Ratios are compared by cross-multiplication.

In this section *E* is the cycle of an epoch tick, and a value "in cycle *t*"
is the value that the climber sees in that cycle. After a commit the climber
sees the new active values from cycle *E* + 1 (section 6). ``sat16(x)`` clamps
a signed value to −32768 to 32767, ``>>>`` is an arithmetic (floor) shift,
``>>`` a logical shift of an unsigned value, and ``msb(x)`` the index of the
highest set bit of x (−1 for x = 0). Every sum and difference is exact unless
a width is given.

14.1 Running and idle
---------------------

The climber runs in cycle *t* when all of the following hold in that cycle:
CTRL.EN is set (``cfg.enable``), the sequencer is running
(``dvfs.running``) and not at the safe point (``dvfs.safe_active`` low), and
MODE is 1 (cap-and-climb) or 2 (energy-efficiency).

While it does not run, the climber is idle. Its request of cluster *c* then
follows the arbiter's grant: in every cycle in which ``request[c]`` differs
from ``grant[c]`` it takes the grant at the end of the cycle. The arbiter
ignores the request in fixed and thermal-only mode, and at a mode entry the
request already equals the present grant, so the entry causes no transition.
The base codes, filters, step sizes, per-code terms and status words hold
their values while idle. No other register of the climber changes while idle.

The climber starts in the first cycle *R* in which it runs after a cycle in
which it did not (a commit that enters a climbing mode, the end of the
start-up or of a safe point while a climbing mode is active, or the first
cycle after reset release in which all conditions hold). At the end of cycle
*R*:

- every base code and every request take the grant of the cluster in cycle
  *R*, and the requests hold that value until the first pair starts,
- every filtered gradient and every per-code term (section 14.5.4) is cleared
  to 0,
- every step size takes STEP_MIN (0 acts as 1),
- every last direction is cleared (none), and every pair-to-pair reference is
  marked invalid,
- the LFSR is loaded with SEED (0 acts as 0x0001),
- CLIMB_STATUS, BUDGET_CUT and HALF_DELTA are cleared, ENTRY takes 0, and
- event EV_CLIMB_START is reported (section 14.10).

Every request resets to 255 (no limit). From then on the idle rule above or a
start sets it.

The climber stops in the first cycle in which it no longer runs (a disable, a
safe point, or a commit that leaves the climbing modes). A pair in progress
and a pair-end computation in progress are abandoned without counts or
events, PAIR_ACTIVE and BUDGET_CUT clear at the end of that cycle, and an
estimate not yet answered is no longer awaited. Cluster results already
written by the abandoned computation (section 14.8) keep their new values. A
stop and a start can follow in consecutive cycles, and the start then behaves
as above.

A change between the two climbing modes at a commit does not stop the
climber. The new mode's rules apply from the next pair-end computation that
starts after the commit (section 14.11).

14.2 Cluster limits and the pair entry
--------------------------------------

The cluster limits used by the climber are sampled in cycle *E* + 1 of each
pair tick and used for that whole computation and the pair that follows:

- ``F_LO``, the ``fcode`` of compute entry 0 (0 acts as 1),
- the usable entries, 0 to *N*, where *N* is the highest compute entry whose
  guarded code ``vcode + LL_GUARD_C`` is at most 255 (*N* = 0 when no entry
  qualifies), and ``TOP`` = ``fcode(N)``, or F_LO when no entry qualifies,
- ``F_HI_c = min(FMAX_c, TOP)``,
- the pull-down ceiling ``C_c = min(l, thermal ceiling[c], oc, FMAX_c)``,
  where ``oc`` is ``telem.oc_ceiling`` while ``telem.oc_active`` is high and
  255 otherwise, and ``l`` is the limiter ceiling, or ``max(F_LO, limiter
  ceiling − δ)`` while the limiter ceiling is active and λ equals
  LAMBDA_MIN, and the cluster's top ``hi_c = min(F_HI_c, C_c)``,
- the pair floor ``H_f``, the highest of ``min(255, F_LO + δ)`` and
  ``dvfs.fcode_held[c]`` over the clusters with ``dvfs.clk_fault[c]`` high,
  with δ = DELTA (0 acts as 1),
- ``L_g``, the lowest of ``LIMIT_i − GUARD_i`` over the three windows, taken
  as 0 when negative and as 65535 when above it,
- ``P_t = min(limit.total_pwr, 65535)``, the latest µs total power,
- LL_GUARD_C, for the voltage codes below.

With λ at its floor, a limiter ceiling that clipped the upper half of every
pair would leave each cluster out of its pair (section 14.4). Nothing would
then be asked, λ would stay at its floor, and the ceiling, which holds the
power where its rises wait, would never release. With the bases δ below the
ceiling both halves fit, the pairs measure, and the budget and λ take over
from the ceiling.

In this section ``fcode(i)`` and ``vcode(i)`` are the fields of compute entry
*i*. The *entry of a code x* is the lowest usable entry *i* with ``fcode(i)
≥ x``, or *N* when no usable entry qualifies. It is found by parallel compares
and a priority select, as in the arbiter. For an entry *i*, ``F(i) =
fcode(i)``, the lowest code of the entry is ``L(i) = fcode(i − 1) + 1`` for
*i* > 0 and F_LO for *i* = 0, and its voltage code is ``V(i) = min(255, vcode(i)
+ LL_GUARD_C)``. The bound matters only for the pair's own entry after a
commit that raised the guard while the pair ran.

Each pair runs at one entry *e*, the entry of ``max(b_0, …, b_7, H_f)`` over
the base codes with which the pair starts. The highest cluster then needs
entry *e* in both halves, and no request passes ``F(e)``, so the rail stays at
one code throughout the pair unless a ceiling or a fault moves it. That code
is ``V(e)``, or the code of a higher entry when a divider hop runs a cluster
one code above its request (section 10.3). *e* is shown in
CLIMB_PAIRS.ENTRY. The floor ``F_LO + δ`` gives the pair room for its
perturbation when every cluster sits at F_LO, which in a one-code entry 0
would otherwise clamp both halves to the same code. For the same reason every
entry above entry 0 should span at least δ + 1 codes.

14.3 Pairs and requests
-----------------------

The + epoch of a pair is an epoch whose pair phase is 0, and the − epoch is the
following epoch, whose phase is 1 (section 7). In the tick cycle the timebase
already shows the new phase, so a *pair tick* is an epoch tick with
``pair_phase`` = 0 and a *mid tick* is an epoch tick with ``pair_phase`` = 1.

At every pair tick *E* in which the climber runs, other than its start cycle
*R*, and no computation is in progress, the pair-end computation starts. A
pair that was in progress at *E* ends at *E*, and its results are computed
(section 14.5 to 14.7). If no pair was in progress (the first pair tick after a
start), no cluster is measured and the computation makes only the pull-down
and the budget pass with no step. The computation ends in cycle *Z*, and at
the end of cycle *Z* a new pair starts (section 14.8 gives *Z*):

1. The LFSR advances 8 steps and the sign pattern *S* is its bits 7 to 0.
   Bit *c* of *S* gives the sign of cluster *c*: ``s_c = +1`` when the bit is
   1, and −1 when it is 0.
2. The new base codes ``b_c`` take their values (section 14.7), and the pair
   entry *e* is found from them and ``H_f``.
3. The perturbation of the pair is δ' (section 14.7.4).
4. The codes of the two halves are

   ``u_c = clamp_c(b_c + δ')``, ``d_c = clamp_c(b_c − δ')``,

   with ``clamp_c(x) = max(lo_c, min(x, hi'_c))`` on the exact signed value,
   ``hi'_c = min(F_HI_c, F(e))``, and ``lo_c = max(F_LO, L(e))`` when ``b_c ≥
   L(e)`` and F_LO otherwise. *u* is the up code and *d* the down code. The +
   epoch requests ``r+_c = u_c`` when ``s_c`` = +1 and ``d_c`` otherwise,
   and the − epoch requests the other code, ``r−_c``.
5. ``request[c]`` takes ``r+_c``, CLIMB_STATUS.SIGN takes *S*,
   CLIMB_STATUS.SKIPPED is cleared, and PAIR_ACTIVE is set.

PAIR_ACTIVE is set at the first pair start after a start and stays set until
the climber stops. It is not cleared at a pair tick, so it also reads 1 from
*E* to *Z* while the computation runs between two pairs.

At the mid tick *M* of a pair in progress, ``request[c]`` takes ``r−_c`` at
the end of cycle *M*. The pair ends at the next pair tick.

The LFSR is 16 bits wide, Galois form, shifting right, with the polynomial
x\ :sup:`16` + x\ :sup:`14` + x\ :sup:`13` + x\ :sup:`11` + 1. One step is

``x ← (x >> 1) ^ (x[0] ? 0xB400 : 0)``.

It is loaded only at a start, and advances only when a pair starts. A commit
of a new SEED therefore takes effect at the next start.

14.4 Settle point, window and left-out clusters
-----------------------------------------------

The epoch tick is µs tick 0 of its epoch. The settle point *P* of a half is
µs tick number max(1, SETTLE_US) of the epoch. The half has no settle point
when its epoch ends first, or when a pair-end computation is in progress in
that cycle. SETTLE_US must therefore cover the computation (section 14.8) and
the slowest transition, a rail raise plus a relock.

The measurement window of a half opens at the end of its settle-point cycle
and closes at the end of the epoch tick that ends the half. A value sampled in
cycle *t* belongs to the window when *P* < *t* ≤ *E*\ :sub:`end`.

In the cycle of the settle point a cluster is left out of the pair when, in
that cycle, ``dvfs.clk_busy[c]`` is high, ``dvfs.clk_fault[c]`` is high,
``dvfs.fcode_ack[c]`` differs from ``grant[c]``, or ``grant[c]`` differs from
``request[c]``. The last condition catches a half whose perturbation was cut
by a ceiling or by the arbiter's clip.

Every cluster is left out of the pair when any of the following holds:

- a half has no settle point,
- in the cycle of the − settle point or of a half's window,
  ``dvfs.vcode_ack[0]`` differs from its value at the + settle point,
- the two windows saw different numbers of proxy samples (*n*\ :sub:`+` ≠
  *n*\ :sub:`−`, section 14.4.1), or none.

CLIMB_STATUS.SKIPPED collects the clusters left out at the settle points of
the present pair. Its bits are set at the end of the settle-point cycle, or of
the epoch tick that ends a half without a settle point (all eight). The rail
and sample conditions are applied by the computation and are not shown in
SKIPPED.

14.4.1 Measurement
~~~~~~~~~~~~~~~~~~

Work. In every µs tick cycle *U* while running, the climber samples
``work_count[c]`` and forms ``w = (work_count[c](U) − work_count[c](U')) mod
2^32``, where *U'* is the previous µs tick. When *U* is in the window, w is
added to the 48-bit work sum of that half, ``T+_c`` or ``T−_c``. The sums are
cleared at the settle point, so ``T±_c`` is the work counted from the settle
point to the end of the epoch, exact modulo 2\ :sup:`48`. The first tick after
a start only loads the previous sample.

Power. In every cycle with ``proxy.rail_est_valid`` high that is in the
window, ``proxy.cluster_pwr[c]`` is added to the 32-bit power sum ``P±_c``,
``limit.total_pwr`` to the 32-bit total sum ``S±``, and 1 to the 16-bit
sample count ``n±`` (saturating). The sums and counts are cleared at the
settle point and cannot overflow for epochs up to 10,000 µs. The pair's
sample count is ``n = n−``.

14.5 Gradients and step rule
----------------------------

For every cluster the half sums are mapped to the up and down half by the
sign: ``T_u = T+`` and ``T_d = T−`` when ``s_c`` = +1, and the other way round
otherwise. The same holds for P and the codes (``f_u = u_c``, ``f_d = d_c`` of
the ended pair). ``b`` is the base code with which the pair ran and ``g = f_u
− f_d`` its gap. A cluster is *measured* when a pair was in progress, it was
not left out, ``g`` > 0, and no commit was made inside the pair. A cluster
that is not kept (section 14.5.1) keeps its filters, per-code terms, *k* and
*h*, and takes no step of its own.

14.5.1 Phase-change test
~~~~~~~~~~~~~~~~~~~~~~~~

The test is made for every measured cluster. With θ = PHASE_THR:

1. Halves. ``n = max(0, msb(T_u | T_d) − 14)``, ``a = T_u >> n``,
   ``z = T_d >> n`` (both below 2\ :sup:`15`). The cluster is flagged when

   ``256·a < (256 − θ)·z``, or

   ``128·(a·f_d) > z·W`` with ``W = ((256 + θ)·f_u) >> 1``.

2. Pair to pair, only while the cluster's reference is valid. ``M = T_u +
   T_d`` (49 bits) and the reference ``M'`` with base ``b'`` from the previous
   pair. The pair with the higher base is *h* and the other *l*; when ``b =
   b'`` the present pair is *h*. ``n = max(0, msb(M | M') − 14)``, ``a =
   M_h >> n``, ``z = M_l >> n``, and the test of step 1 is made with
   ``b_h`` and ``b_l`` in place of ``f_u`` and ``f_d``.

A steady cluster's ratio ``T_u / T_d`` lies between 1 (memory-bound) and
``f_u / f_d`` (compute-bound), and the test flags a ratio outside that band
widened by θ/256 on each side. A flagged cluster's pair is discarded for that
cluster alone. A measured, unflagged cluster is *kept*.

14.5.2 Gradient terms and filter
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

For every kept cluster:

====================  ==============================================================
Quantity              Definition
====================  ==============================================================
``ΔT``                ``T_u − T_d``, 49-bit signed
``ΔP``                ``P_u − P_d``, 33-bit signed, the cluster's own power
``g_T``               ``sat16(ΔT >>> T_SHIFT)``
``g_P``               ``sat16(ΔP >>> P_SHIFT)``
``G_T``               ``G_T + ((g_T − G_T) >>> FILT_K)``, with ``g_T − G_T`` exact
``G_P``               ``G_P + ((g_P − G_P) >>> FILT_K)``
====================  ==============================================================

``G_T`` and ``G_P`` are the filtered gradients (CLIMB_GT, CLIMB_GP), and the
rule below uses their new values. Both halves run at one rail voltage, so
``ΔP`` holds no share of a rail step.

14.5.3 Step rule
~~~~~~~~~~~~~~~~

The rule is evaluated twice per kept cluster, on the filtered pair
``(G_T, G_P)`` and on the raw pair ``(g_T, g_P)``, giving the directions
``d_f`` and ``d_r`` in {−1, 0, +1}. λ is ``limit.lambda`` in cycle *E* + 132,
L = LAMBDA_SHIFT and D = DEAD_BAND. Products are exact.

Cap rule. ``x = G_T·2^L − λ·G_P``. The direction is +1 when ``x > D·2^L``,
−1 when ``x < −D·2^L`` and 0 otherwise.

Energy-efficiency mode uses the cluster's own pair power and throughput,
scaled like the gradients and normalised together:

``T' = (T_u + T_d) >> T_SHIFT``, ``P' = (P_u + P_d) >> P_SHIFT``,
``n = max(0, msb(T' | P') − 14)``, ``T_e = T' >> n``, ``P_e = P' >> n``.

When ``λ·P_e ≥ T_e·2^L`` (λ is the larger weight) the cap rule is used.
Otherwise ``y = G_T·P_e − G_P·T_e``, and the direction is +1 when ``y > D·P_e``,
−1 when ``y < −D·P_e`` and 0 otherwise. The choice is made once per cluster
and applies to both evaluations.

Elasticity. With ``a`` and ``z`` from step 1 of section 14.5.1, ``Σf = f_u +
f_d`` and ``Δf = f_u − f_d``, the cluster's throughput elasticity over the
pair is below κ = KAPPA/64 (the cluster is *inelastic*) when

``64·(a − z)·Σf < (a + z)·(KAPPA·Δf)``,

and the cluster is *elastic* otherwise. In both modes the verdict overrides
the rule, for both ``d_f`` and ``d_r``:

- energy-efficiency mode, elastic: both become +1,
- cap-and-climb mode, inelastic: both become −1.

A memory-bound cluster whose pair lies wholly above its knee is inelastic. In
cap-and-climb mode it steps down toward the knee, because frequency above the
knee buys no throughput. In energy-efficiency mode it follows the rule down
until its pair straddles the knee, where it turns elastic and is sent back
up. The flip halves the step (section 14.5.4), so the cluster parks with its −
half at or above the knee and within one step of it.

Agreement. The cluster's direction is ``d = d_f`` when ``d_r = d_f``, and 0
otherwise, so a filter's lag never carries a cluster on past a knee.

14.5.4 Step size and per-code terms
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Each cluster keeps a step size *k* (CLIMB_STEP) and a last direction *h*
(none, up or down). With ``k_min = max(1, STEP_MIN)`` and ``k_max =
max(k_min, STEP_MAX)``, a kept cluster with ``d ≠ 0`` updates:

==============================================================  ====================
Condition, first that holds                                     New *k* before clamp
==============================================================  ====================
Energy-efficiency mode, a forced step up                        ``k >> 1``
*h* is not none and ``d ≠ h`` (a flip)                          ``k >> 1``
*h* = ``d``                                                     ``2·k``
*h* is none                                                     *k*
==============================================================  ====================

A step up is forced when an elastic cluster in energy-efficiency mode had
not been given +1 by the rule in both evaluations. It counts as a flip, so a
memory-bound cluster that the verdict sends back above its knee settles there
instead of doubling its step. A cap-rule step down doubles like a step up,
unless it is limited (section 14.7.7).
λ is formed from present values and answers within a pair, and a poorer
cluster that must give its power to a better one otherwise descends by δ a
pair and needs more pairs than the 60-epoch target leaves. The new *k* is
clamped to [k_min, k_max], and the cluster's move is ``m = d·k·δ`` codes
with δ = DELTA (0 acts as 1). After a flip or a forced step up *h* takes
none, and otherwise it takes ``d``, so a cluster that turned at a knee
resumes at the halved step instead of doubling it at once and cycling around
the knee. A kept cluster with ``d = 0``, and every cluster that is not kept,
has ``m = 0`` and keeps *k* and *h*.

Knee floor. Each cluster keeps a knee floor ``K_c`` (0 after a start) and the
throughput ``T_c`` at the floor code, with a valid bit. A kept cluster whose
step is forced up sets ``K_c ← min(255, b + k·δ)`` with its new *k*, the base
that the step aims at, and marks ``T_c`` not valid. A step down in
energy-efficiency mode stops at the floor: its move is ``m = −min(k·δ, max(0,
b − K_c))``. The floor holds a memory-bound cluster at the base where its pair
last straddled the knee, one step above it, so that the cluster parks there
with its − half at or above the knee. The step size after a pull-down
(section 14.7.3) is judged on the move before this limit.

The floor follows a knee that falls without a phase flag, such as a memory
ceiling that drops slowly. In energy-efficiency mode a kept cluster with
``K_c ≠ 0`` and ``b = K_c`` takes its pair throughput ``S = T_u + T_d`` as the
throughput now, before the move is formed:

- when ``T_c`` is not valid, ``T_c ← S`` and it becomes valid,
- otherwise, when ``K_c > δ`` and ``(K_c − δ)·T_c ≥ K_c·S``, the floor is
  lowered by one step, ``K_c ← K_c − δ``, and ``T_c ← S``.

A floor lowered in a pair limits that pair's own step down. ``S`` stands for
the throughput at the new floor because a cluster on its memory ceiling has
the same throughput one step lower. The products are exact, 57 bits wide.

Elasticity alone cannot lower the floor, because a pair at an unchanged knee
always finds elasticity below κ and the floor would fall every pair. The
throughput test lowers it only when the throughput has fallen in proportion
to the floor code, which marks a lower knee, and at a steady knee ``S = T_c``
fails the test. The floor moves by at most δ a pair. For a knee that falls by
at most one code a pair without a phase flag, every cluster's − half must lie
at or above the new knee and within δ of it no more than 12 pairs after the
knee's last fall, and its base must then hold still while the knee does. A
cluster flagged by the phase test clears its floor and ``T_c``, because its
knee may have moved.

Every kept cluster also updates two per-code terms, kept from pair to pair
for the budget and the crossings:

- the cost per code ``q = (max(g_P, 0) · RECIP(g)) >> 15``,
- the gain per code ``y = ±((|g_T| · RECIP(g)) >> 15)``, with the sign of
  ``g_T``,

where ``RECIP(g) = ⌈32768 / g⌉`` for the gap *g* of 1 to 30, a constant
table, and ``g_T`` and ``g_P`` are the pair's own gradients (section 14.5.2).
``|g_T|`` is at most 32768 and is taken as a 16-bit unsigned operand. *q* is
in the units of ``g_P`` (budget units) and *y* in those of ``G_T``, both per
frequency code.

Both terms use the raw gradient of the pair whose gap they divide by. The gap
alternates with HALF_DELTA from pair to pair, while ``G_T`` spans several
pairs, so a gain formed from ``G_T`` swung with the gap, and the crossing's
gain per budget unit, and with it the set of poorer clusters, changed at
every pair.

14.6 Targets and crossings
--------------------------

The base code of every cluster, measured or not, moves toward a target at
each computation. For a level *j* of 0 to 8 the target is

``t_c(j) = max(F_LO, min(b_c + v_c(j), hi_c, X_c))``,

where ``v_c(j) = m_c`` when ``m_c ≤ 0``, ``v_c(j) = m_c >> j`` for a step up
(``m_c`` > 0) at levels 0 to 7, and 0 for a step up at level 8. ``X_c`` is
255 unless a crossing decision below sets it. Level 0 is the full step, each
level halves every step up, and level 8 takes none. Step-downs and the
pull-down to ``hi_c`` apply at every level, so the climber does not wind up
against a ceiling, and the pull-down uses only the ceilings, never the grant.

The *top* of level *j* is ``M_j = max(t_0(j), …, t_7(j), H_f)`` and its entry
``e_j`` is the entry of ``M_j``. ``e* = e_0`` is the entry that the full step
needs, taken before any ``X_c`` is set.

14.6.1 Rail estimates
~~~~~~~~~~~~~~~~~~~~~

At every computation the climber asks the proxy for two rail estimates. In
cycle *E* + 392 ``proxy.est_req`` is high for one cycle, with ``est_vcode[0]
= V(e)`` and ``est_vcode[1] = V(e*)`` when ``e* > e``, and ``V(e − 1)``
otherwise (``V(0)`` when *e* = 0). Both codes hold their values until the next
request. The climber then waits for ``proxy.est_valid``. The first cycle *W*
from *E* + 393 to *E* + 2440 with ``est_valid`` high gives ``R_0 =
est_rail[0]`` and ``R_1 = est_rail[1]``, and the estimates are *present*. When
no answer arrives, *W* is *E* + 2440 and the estimates are absent. An
``est_valid`` in any other cycle is ignored.

The predicted rail change, in budget units, is

``D_R = min(65535, (min(|R_1 − R_0|, 65535) · n) >> P_SHIFT)``,

and its weight is ``T_R = (λ · D_R) >> L``, in the units of ``G_T``. Both
are 0 when the estimates are absent.

14.6.2 Crossing up
~~~~~~~~~~~~~~~~~~

No crossing is tested at a computation that ends no pair (the first after
a start). When ``e* > e``, the crossing set *X* holds the clusters with
``t_c(0) > F(e)``. A crossing opens every code of entry *e** to the clusters
that climb, so each is credited with ``w_c = max(0, u_c − F(e))`` codes, with
``u_c = max(t_c(0), min(hi_c, F(e*)))``. Every member of *X* and every other
cluster with a step up (``m_c`` > 0) is credited. The gain and the predicted
cost of the crossing, summed over the eight clusters and exact, are

``G_X = Σ y_c · w_c`` (28-bit signed) and
``C_X = D_R + Σ q_c · w_c`` (27 bits),

where ``w_c`` is 0 for a cluster outside *X* with ``m_c ≤ 0``. For a cluster
outside *X* ``t_c(0) ≤ F(e)``, so its credit is ``max(0, min(hi_c, F(e*)) −
F(e))``. The credit of these clusters enters ``G_X`` and ``C_X`` only. The
crossing set, the best member, the clamps and the parked members are those of
*X*.

The crossing passes its λ test when the estimates are present and

- in cap-and-climb mode, ``G_X > T_R + D``,
- in energy-efficiency mode, every cluster of *X* was kept and elastic in this
  pair.

It is taken when it passes its λ test and, in cap-and-climb mode, could also
fit (below). Otherwise it is refused: every cluster of *X* takes ``X_c =
F(e)`` and is reported parked (CLIMB_STATUS.PARKED), and its *k* takes k_min
and *h* none at the end of the computation. A crossing refused because it
could not fit is treated exactly as one refused by its λ test, and it asks
nothing (section 14.7.5).

The credit matters where a poorer cluster must give up power for a crossing.
Credited with only this pair's step, a crossing of δ codes into an entry of
1.5δ codes was priced below the poorer cluster's own ratio, and each waited
for the other: λ settled at the crossing's price, the poorer cluster sat in
its dead band, and the exchange scenario stayed below 97 % at two of three
LFSR seeds. The clusters outside *X* that step up are credited because they
gain the same entry. Without them a crossing with few members is priced
mostly by ``D_R``, its ``G_X / C_X`` lies below every cluster's own ratio, no
cluster counts as poorer and the crossing never fits, as after a change from
thermal-only mode with every cluster below the entry edge.

Fit of a crossing up. The test is made in cap-and-climb mode for a crossing
that passed its λ test, before the levels of section 14.7.2, and uses the
values below.

================  ==============================================================
Quantity          Definition
================  ==============================================================
*b*               The best member, the member of *X* with the highest
                  ``y_c / q_c``
``C_min``         ``D_R + q_b · max(0, t_b(0) − b_b)``, the smallest cost of
                  the crossing, 24 bits
``n_X``           ``max(0, msb(G_X | C_X) − 15)``
``G'``, ``C'``    ``G_X >> n_X`` and ``C_X >> n_X``, both below 2\ :sup:`16`
*F*               ``Σ q_p · max(0, b_p − F_LO)`` over the poorer clusters *p*,
                  26 bits
================  ==============================================================

The members are ranked in three classes, highest first: ``q_c = 0`` with
``y_c > 0``, then ``q_c > 0``, then ``q_c = 0`` with ``y_c ≤ 0``. Within the
middle class member *i* ranks above member *j* when ``y_i · q_j > y_j · q_i``
(exact, signed). Members of equal rank, including any two of the first or of
the last class, are tied, and a tie goes to the lower index. ``b_b`` is the
base code with which the pair ran, so the product in ``C_min`` is the cost of
the best member's own full step, before any crossing clamp.

A cluster *p* other than *b*, a member of *X* or not, is *poorer* when all of
the following hold:

- it was kept in this pair (section 14.5.1), so its filtered gradients were
  updated,
- it was elastic in this pair (section 14.5.3),
- ``G_P,p > 0``,
- ``G_T,p · C' + D · C' < G' · G_P,p``, with ``G_T,p`` and ``G_P,p`` its new
  filtered gradients and exact products.

The last condition is the cap rule's step-down condition at ``λ = G_X /
C_X``, the crossing's gain per budget unit, scaled to 16-bit operands as the
energy-efficiency rule scales ``T_e`` and ``P_e`` (section 14.5.3). ``G_X`` is
positive whenever the test is made, because ``T_R`` and *D* are not negative.
On the unsigned multiplier ``G_T,p · C'`` is formed as ``|G_T,p| · C'`` and
takes the sign of ``G_T,p``, while ``D · C'`` and ``G' · G_P,p`` have
unsigned operands.

A cluster that meets the first three conditions but not the last is still
poorer when it is in the held set *K*. A computation that takes a crossing up
in cap-and-climb mode sets *K* to the clusters other than its *b* that met all
four conditions in it, and every other computation empties *K*. *K* is also
emptied when the climber starts. A cluster counted only through *K* does
not enter the next *K*, so the hold lasts one pair.

The hold is needed because ``G_X / C_X`` is formed from one pair's raw terms
while a poorer cluster's ratio comes from its filtered gradients. A poorer
cluster whose ratio, with the dead band, lies within about 2 % of the
crossing's price can leave the set in one pair through the noise in ``q_c``
and ``D_R`` alone. The crossing then could not fit, asked nothing, and λ fell
by the unused headroom at the full rate. In the exchange scenario at its
second LFSR seed this undid four pairs of λ's climb, and the poorer clusters
stepped down only at pair 26, at 95.3 % of the optimum. A crossing that
misses two pairs in turn is still refused.

The crossing could fit when both of the following hold, exact and signed:

- ``H + F ≥ C_min``, with *H* the headroom of section 14.7.1 including the
  current term,
- ``H_X + F ≥ C_min``, with ``H_X`` the room under the current limit at the
  target voltage (section 14.7.1). This side is met when ``H_X`` is 65535,
  which includes every computation with ``telem.stale[0]`` high in cycle
  *E* + 1.

It is then taken and goes on to the levels as before, where the budget can
still cut it. Otherwise it is refused.

A poorer cluster is counted whatever its own verdict, because at a λ below
its ratio it asks up or sits parked beside the members, and only a rising λ
turns it down. A cluster below κ is left out, because it already steps down
toward its knee and λ cannot move it below the knee. So a refused crossing
asks while λ could still free enough power for it, λ climbs until a poorer
cluster has stepped down far enough or λ prices the crossing out, and a
crossing that can never fit sends no cluster down for nothing.

14.6.3 Crossing down
~~~~~~~~~~~~~~~~~~~~

In cap-and-climb mode a crossing down is tested when ``e* = e`` > 0, ``H_f ≤
F(e − 1)`` and the estimates are present. The clusters of the top entry *Y*,
those with ``t_c(0) > F(e − 1)``, are moved down together when every one of
them was kept in this pair with its own step down (``m_c`` < 0, so raw and
filtered rule agree beyond the dead band, or the cluster is inelastic), and
λ prices the saving above their lost throughput:

``T_R > Σ y_c · (t_c(0) − F(e − 1)) + D``, summed over *Y*.

Every cluster of *Y* then takes ``X_c = F(e − 1)``. The crossing never fires
while a cluster of the top entry steps up or sits in its dead band. The
saving includes the rail step on every cluster, so its price lies below λ's
settling point inside the entry, and a crossing down on the price alone would
cycle the rail between two entries. No crossing down is made
in energy-efficiency mode. There an elastic cluster is never moved down by a
crossing, and the inelastic ones reach the lower entries by their own steps.

14.7 Step budget
----------------

14.7.1 Headroom
~~~~~~~~~~~~~~~

The budget is kept in budget units, the units of ``g_P``: a window sum of
*n* proxy samples shifted right by P_SHIFT. The headroom is

``H = A − max(B, C)``, 33-bit signed,

with ``A = (L_g · n) >> P_SHIFT``, ``B = (P_t · n) >> P_SHIFT`` and ``C =
(S+ + S−) >> (1 + P_SHIFT)``. The present power is therefore the higher of the
latest µs total and the pair's mean, never a window value, which lags the
power by its time constant.

The current term keeps the climber from climbing into the current limit and
leaving the limiter's ceiling to cut it back every pair. It is formed from the
compute rail's median voltage ``V_c`` and current ``I_c``, the flag
``telem.stale[0]``, ILIMIT, IGUARD and the compute rail gain ``GAIN_C``, all
sampled in cycle *E* + 1, and from the current sums ``I±`` of the two windows
(each in-window proxy sample adds ``telem.i_med[0]`` of its cycle to a 28-bit
sum of its half, cleared at the settle point). The table below defines it.

====================  ==============================================================
Quantity              Definition
====================  ==============================================================
``I_L``               ``max(0, ILIMIT − IGUARD)``, the current limit less its guard
``I_n``               ``max(I_c · n, (I+ + I−) >> 1)``, the present current times *n*
``L_n``               ``I_L · n``, 28 bits, exact
``R_I``               ``min(65535, max(0, L_n − I_n))``
``W_I``               ``min(65535, (R_I · V_c) >> 8)``
``H_I``               ``((W_I · GAIN_C) >> 16) >> P_SHIFT``
====================  ==============================================================

``H_I`` is the current headroom in budget units, formed as the telemetry forms
a rail power. When ``telem.stale[0]`` was low in cycle *E* + 1 and ``H_I <
H``, H takes ``H_I``. While compute telemetry is stale its samples hold their
last fresh values, so the current term is left out and H is the power term
alone. The power term then counts the proxy's rail estimate through the
limiter's total, and the limiter's ceiling still watches the held current.
The budget counts from L − G, which is also the level above which a window
channel of the limiter is over (section 9.4). A climber settled at its budget
can therefore meet the ceiling when a sample rises past L − G.

A crossing up raises the rail, and at a higher voltage the same current
limit allows more power. In cap-and-climb mode the fit of a crossing up
(section 14.6.2) is therefore also judged against the current limit at the
voltage of its entry *e**. The rail's sample voltage after the crossing is
taken as ``V_c`` raised by the proxy's voltage map over the code rise ``Δ_V =
V(e*) − V(e)``, that is by ``Δ_V · VMAP_SLOPE / 256``, so that the load
line's drop at the present current carries over. The power that the limit
allows in addition at that voltage, in budget units, is formed as in the
table below, with VMAP_SLOPE as active in cycle *E* + 1.

====================  ==============================================================
Quantity              Definition
====================  ==============================================================
``x_L``               ``msb(L_n) − 15``, at most 12
``L_m``               ``L_n · 2^(−x_L)``, 16 bits with bit 15 set (0 when ``L_n`` = 0)
``U_1``               ``(L_m · VMAP_SLOPE) >> 16``
``U_2``               ``(U_1 · GAIN_C) >> 16``
``U``                 ``(U_2 · Δ_V) · 2^(x_L − P_SHIFT)``, rounded down
``H_X``               ``min(65535, H_I + U)``, or 65535 when ``W_I`` = 65535 or
                      ``telem.stale[0]`` was high in cycle *E* + 1
====================  ==============================================================

``U_2 · 2^x_L`` is ``I_L · n · VMAP_SLOPE · GAIN_C / 2^32``, the power per
voltage code at the current limit over *n* samples, so ``H_X`` is the room
under ``I_L`` times the target voltage. While the present current is within
``I_L``, a crossing fits on this side when the compute power that stays after
the poorer clusters have freed theirs, plus the crossing's smallest cost,
stays within ``I_L`` times the target voltage. Every shift truncates, so
``U`` never exceeds the exact value.

The current side is part of the fit and not a check of its own, because a
refused crossing asks nothing. Checked alone, a crossing at the current limit
was refused in every pair, λ fell to its floor, no poorer cluster stepped
down to make room, and the climber stayed at entry 12 of the current-limit
scenario. Within the fit the crossing keeps asking while the poorer clusters
could still free enough power under the limit.

A ``W_I`` of 65535 means that the present room is beyond what the check
resolves, and the current side is then met. In energy-efficiency mode no
crossing is judged against the current limit.

14.7.2 Levels
~~~~~~~~~~~~~

The cost of level *j* is ``Q_j = Σ q_c · max(0, t_c(j) − b_c)`` over all eight
clusters, each step priced from its own cost per code over the codes it
actually moves. Level *j* from 0 to 7 fits when ``Q_j ≤ H`` and, if a crossing
up was taken and ``e_j > e``, also

``min(H − Q_j, 65535) · (V(e*) − V(e)) ≥ D_R · (V(e_j) − V(e))``,

which scales the predicted rail change to the level's entry. Level 8 always
fits. The chosen level *J* is the lowest level that fits, and every new base
code is ``b_c ← t_c(J)``, except for a limited step down (section 14.7.7).
Every other step down is therefore taken whole, and every step up is halved
until the sum fits, down to none.

14.7.3 Step size after a limit
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

When ``b_c + m_c > hi_c`` and ``b_c + m_c > F_LO``, a ceiling or F_HI and not
the step set the base. The cluster's *k* then takes k_min and *h* takes none,
after the update of section 14.5.4. This keeps a cluster that was pulled down
from jumping back by its old step size at the next pair.

At the end of the computation (cycle *Z*), a cluster with a step up (``m_c``
> 0) that is not parked takes ``k ← max(k_min, k >> J)`` when *J* > 0 (0 for
*J* = 8), the step that the budget let it take, so that *k* does not wind up
while the cap holds the cluster. Its *h* takes none, so that a step-up that
the budget cut does not double at the next pair. A parked cluster takes
k_min and *h* none (section 14.6.2), so a held crossing does not double
either.

14.7.4 Budget flag and δ
~~~~~~~~~~~~~~~~~~~~~~~~

``budget_cut`` (CLIMB_PAIRS.BUDGET_CUT) takes, at the end of the computation,
1 when *J* > 0 and ``t_c(0) > b_c`` for some cluster, and 0 otherwise. It
holds until the next computation ends or the climber stops. It is a status
bit only and does not enter λ.

The next pair's perturbation is checked against the headroom left after the
step. With the new sign pattern *S*, ``Q+ = Σ q_c`` over the clusters with
``s_c`` = +1, ``Q− = Σ q_c`` over the others, and ``K = min(65535, max(Q+,
Q−))``, the pair runs at ``δ' = δ`` when ``K · δ ≤ H − Q_J``, and at ``δ' =
max(1, δ >> 1)`` otherwise. CLIMB_PAIRS.HALF_DELTA shows the second case.

14.7.5 Asks and the price strobe
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

At every computation that ends a pair the climber hands λ's error to the
limiter (section 9.3). The asks are the full predicted cost of every step-up
and crossing that passed its λ test at the present λ, before the budget halves
any:

``A = min(2^20 − 1, Q_0 + D_X)``,

where ``Q_0`` is the cost of level 0 (section 14.7.2, with the clamps of the
crossing decisions) and ``D_X = D_R`` when a crossing up was taken in
cap-and-climb mode, and 0 otherwise. An energy-efficiency crossing is decided
by elasticity, not by λ, so it asks nothing. A refused crossing parks its
members at ``F(e)``, so their codes above ``F(e)`` ask nothing, and this
holds for a crossing refused because it could not fit (section 14.6.2) as for
one refused by its λ test. A crossing that passed both tests keeps asking
while the budget cuts it. The headroom handed over is *H* of section 14.7.1,
clamped to ±(2\ :sup:`20` − 1).

The largest single ask is

``A_max = min(2^20 − 1, max(D_X, max over c of q_c · max(0, t_c(0) − b_c)))``,

with every term taken as it enters ``Q_0``, after the crossing clamps. The
limiter compares it with its error (section 9.3).

The price strobe is raised only for a pair that measured something. A
cluster counts when it was kept, so that it updated its filtered gradients:
it was measured (no commit inside the pair, not left out, rail and sample
conditions met) and not flagged by the phase test. A pair in which no cluster
was kept, such as the pair that carries the commit of a cap change or one
whose rail moved over a settle point, raises no strobe, and λ and its
history hold. The asks, the largest ask and the headroom are still formed and
shown on the interface.

The table below gives the strobe and the values that go with it.

=======================  ======================================================
Signal                   Value
=======================  ======================================================
``climb.price_valid``    High for one cycle *S* = *Z* + 1 after a computation
                         that ended a pair in which at least one cluster was
                         kept. A computation abandoned by a stop, one that
                         ended no pair, or one that kept no cluster raises no
                         strobe.
``climb.asks``           *A*, from *W* + 85 until the next computation sets it
``climb.ask_max``        ``A_max``, 20 bits, with the same timing
``climb.room``           *H*, clamped, with the same timing
``climb.running``        High from cycle *R* + 1 to the cycle in which the
                         climber stops (section 14.1)
=======================  ======================================================

So λ rises while the asks exceed the headroom, in proportion to the
shortfall, a cluster with poorer throughput per watt then steps down, and the
power it frees goes to a better cluster or to a waiting crossing.

14.7.6 References and discards
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The pair-to-pair reference of a kept cluster takes ``M`` and the base ``b``
with which the pair ran, and is valid unless a commit was made at the pair
tick *E* that ended the pair. Any other outcome (not measured, flagged)
marks the reference invalid.

14.7.7 Limited steps down
~~~~~~~~~~~~~~~~~~~~~~~~~

In cap-and-climb mode an elastic cluster steps down only by the cap rule, when
λ lies above its own throughput per watt, so that the power it frees can go to
the asks of other clusters. Such a *price step down* of cluster *c* (kept and
elastic in this pair, ``m_c`` < 0) is *limited* when no crossing up passed its
λ test in this computation and

``R − A ≥ q_c · δ``,

exact and signed, with *A* and *R* the asks and the clamped headroom handed to
the limiter (section 14.7.5), ``q_c`` the cluster's new cost per code (section
14.5.4) and δ = DELTA (0 acts as 1). The headroom left after every ask then
covers one step of δ codes of the cluster, so no ask needs the power that the
step would free.

A limited step is not taken. The new base code is ``max(F_LO, min(b_c, hi_c,
X_c))`` in place of ``t_c(J)``, so a ceiling still pulls the base down. At the
end of the computation the cluster takes ``k ← max(k_min, k >> 1)`` and keeps
*h*, which undoes a doubling of this pair.

λ moves by a fraction of its error and falls only after the asks have been
met, so after a long rise against steps that the headroom cannot take it lies
above the poorest cluster's ratio for several pairs. Without the limit that
cluster's doubling steps would carry it to F_LO while the power it frees
stays unused. With it, the cluster waits until λ falls below its ratio or an
ask needs the power again, and then resumes its doubling. A crossing up that
passes its λ test waits for the power of the poorer clusters (section
14.6.2), so no step is limited in its computation.

14.8 Timing
-----------

The computation follows a fixed schedule up to the estimate request, then
waits for the estimates, and ends a fixed 208 cycles after *W*, in cycle ``Z
= W + 208``. The table below gives the cycles relative to the pair tick *E*
and to *W*. A value written "at *t*" changes at the clock edge that ends cycle
*t* and is seen from *t* + 1.

===================================================  ===========================
Action                                               Cycle
===================================================  ===========================
Last work and power additions of the ended half      *E* + 1 to *E* + 3
Cluster limits, ``H_f``, ``L_g``, ``P_t``, commit    *E* + 1
seen
Phase tests, cluster *c*                             *E* + 4 + 16c to *E* + 19 + 16c
λ sampled                                            *E* + 132
Gradients and step rule, cluster *c*                 *E* + 132 + 32c to *E* + 163 + 32c
CLIMB_GT, CLIMB_GP, CLIMB_STEP of *c*, per-code      at *E* + 163 + 32c
terms of *c*
Current term, power per voltage code at the limit    *E* + 132 to *E* + 152
Estimate request, product ``U_2 · Δ_V``              *E* + 392
Estimates taken                                      *W*, *E* + 393 to *E* + 2440
Room at the target voltage ``H_X``                   at *W* + 2
Crossing fit, clamps, parked members, *K*            at *W* + 69
Asks, largest ask and room                           at *W* + 84
Base codes, requests, CLIMB_STATUS, CLIMB_PAIRS,     at *Z* = *W* + 208
PAIR_DISCARD, step after a park or a cut, interrupt
Events of the pair end                               valid in *Z* + 1
− requests at a mid tick *M*                         at *M*
Idle request follows the grant                       at *t*, the cycle of the
                                                     difference
Start of cycle *R*: base, filters, steps, LFSR       at *R*
===================================================  ===========================

A read between *E* + 1 and *Z* can see some clusters' gradients updated and
others not. The computation ends at the latest in *E* + 2648, and the epoch
must be longer than that. With the proxy answering in the round after the
request (section 13.7), *W* is *E* + 772 at 400 cycles per µs and the
computation ends in *E* + 980. A pair tick that meets a computation still in
progress starts no new one.

The multiplier has two stages. The partial products of the operands selected
in cycle *t* are reduced to carry-save words at *t*, and their sum is written
as the product at *t* + 1.

After *W* the multiplier serves the products below, one a cycle. A cycle
gives the one in which the operands are selected, and the product is seen two
cycles later.

=======================================================  ===========================
Products                                                 Cycle
=======================================================  ===========================
Rail change, headroom and current terms                  *W* + 2 to *W* + 7
Crossing gain ``|y_c| · (u_c − F(e))`` of cluster *c*    *W* + 8 + c
Current room and δ check                                 *W* + 16, *W* + 17, *W* + 19
Crossing cost ``q_c · (u_c − F(e))`` of cluster *c*      *W* + 20 + c
Ranking, first round (members 0 and 1, 2 and 3, …)       *W* + 28 to *W* + 35
Ranking, second round                                    *W* + 36, *W* + 37, *W* + 39,
                                                         *W* + 40
``D · C'``                                               *W* + 38
Poorer test, ``|G_T,p| · C'`` then ``G' · G_P,p``, for   *W* + 41 to *W* + 43,
*p* = 0 to 7 in turn                                     *W* + 46 to *W* + 58
Ranking, final                                           *W* + 44 and *W* + 45
``q_p · max(0, b_p − F_LO)`` of cluster *p*              *W* + 59 + p
``q_b · max(0, t_b(0) − b_b)``                           *W* + 67
Level *j*, cluster terms                                 *W* + 72 + 16j to
                                                         *W* + 79 + 16j
Level *j*, rail test                                     *W* + 84 + 16j and
                                                         *W* + 85 + 16j
=======================================================  ===========================

The crossing gain is complete at *W* + 18, the λ tests at *W* + 20, the cost
``C_X`` at *W* + 29 and *b* at *W* + 47. ``n_X`` is formed at *W* + 30 and
``G'`` and ``C'`` at *W* + 31. The fit is decided at *W* + 69, with the
headroom *H* as it stands at *W* + 59, and the levels run from *W* + 70 to
*W* + 199. A ranking match takes two products, ``|y_j| · q_i`` and ``|y_i| ·
q_j`` for the lower index *i* and the higher index *j*, and the sign of each
*y* is applied to its product.

14.9 Registers
--------------

The climber's settings are in CLIMB_CFG0 to CLIMB_CFG3 and CLIMB_DEAD (section
5.4). Their use is given in the table below.

================  ==========  =====  ===============================================
Field             Register    Reset  Use
================  ==========  =====  ===============================================
DELTA             CLIMB_CFG0  4      Perturbation δ in codes (0 acts as 1), and the
                                     unit of the step size
STEP_MIN          CLIMB_CFG0  1      Smallest step size, in units of δ (0 acts as 1)
STEP_MAX          CLIMB_CFG0  8      Largest step size, in units of δ
FILT_K            CLIMB_CFG0  2      Filter shift
KAPPA             CLIMB_CFG0  0x08   Elasticity bound κ, 1/64 units
SEED              CLIMB_CFG1  ACE1   LFSR seed, loaded at a start
SETTLE_US         CLIMB_CFG1  7      Settle point, µs after the epoch tick
T_SHIFT           CLIMB_CFG2  5      Right shift of ΔT and of the pair throughput
P_SHIFT           CLIMB_CFG2  0      Right shift of ΔP, the pair power and the
                                     budget
PHASE_THR         CLIMB_CFG2  0x10   Band widening θ, 1/256 units
DEAD_BAND         CLIMB_DEAD  160    Dead band D of the step rule and the
                                     crossings, G_T units
LAMBDA_SHIFT      CLIMB_CFG3  4      Binary point L of λ
================  ==========  =====  ===============================================

The status words are listed below. They are read-only.

==================  ======================================================================
Register            Fields
==================  ======================================================================
CLIMB_STATUS        [7:0] SIGN, the pattern of the present pair. [15:8] DISCARDED, the
                    clusters whose last ended pair was discarded (flagged, or all eight
                    for a commit inside the pair). [23:16] SKIPPED, clusters left out of
                    the present pair so far. [31:24] PARKED, the clusters that the last
                    computation stopped at F(e) for a refused crossing.
CLIMB_PAIRS         [15:0] PAIRS, pairs ended while running, saturating. [16]
                    PAIR_ACTIVE. [17] BUDGET_CUT. [18] HALF_DELTA, the present pair runs
                    at δ'. [28:24] ENTRY, the entry *e* of the present pair.
CLIMB_STEP          [4c+3:4c] step size *k* of cluster *c*
CLIMB_BASE0..1      base code ``b`` of cluster *c*, byte c&3 of word c>>2
CLIMB_GT0..3        ``G_T``, [15:0] even cluster, [31:16] odd cluster
CLIMB_GP0..3        ``G_P``, same layout
PAIR_DISCARD        [15:0] pairs discarded, saturating
==================  ======================================================================

All read 0 after reset. PAIRS and PAIR_DISCARD count at *Z* of a computation
that ends a pair. PAIR_DISCARD counts a pair once when a commit was made
inside it or at least one cluster was flagged. IRQ_STATUS.PAIR_DISCARD is set
in the same cases, in the same cycle. A cluster left out of a pair is not a
discard. DISCARDED is written at every *Z* that ends a pair, and PARKED,
BUDGET_CUT, HALF_DELTA and ENTRY at every *Z*.

14.10 Events
------------

The climber reports the events below through its event source (source 4). It
reports at most one event per cycle, and the valid is high for one cycle.
Their codes, INDEX and DATA are given in section 15.4.

=================  ==================================================
Event              Valid in cycle
=================  ==================================================
EV_CLIMB_START     *R* + 1
EV_PAIR_SKIP       *P* + 1, or *E* + 1 of a half without a settle point
EV_PHASE_CHANGE    *Z* + 1
EV_PAIR_DISCARD    *Z* + 1
=================  ==================================================

EV_PAIR_SKIP is reported only when at least one cluster is left out at the
settle point. The rail and sample conditions of section 14.4 leave the pair
out without an event. EV_PAIR_DISCARD is reported for a pair with a commit
inside it, and EV_PHASE_CHANGE for a pair with at least one flagged cluster.
The two never meet, because a pair with a commit inside it is not tested. A
settle-point event and a pair-end event never meet, because the settle point
of a half is never inside a computation.

14.11 Meetings
--------------

The outcomes of events that meet are listed below.

===================================================  ==================================================
Meeting                                              Outcome
===================================================  ==================================================
Commit at a mid tick (inside the pair)               The pair runs to its end and is discarded for every
                                                     cluster. Requests are unchanged.
Commit at the pair tick that ends a pair             The pair is not discarded. Its computation uses the
                                                     configuration loaded by the commit, including MODE.
                                                     Its mean is not kept as a reference.
Commit at a pair tick that enters a climbing mode    The climber starts at *E* + 1, and the first pair
                                                     tick after that starts the first pair. If the
                                                     next epoch is a − epoch, that is one epoch later.
Commit at a mid tick that changes between the        The pair is discarded, and the next computation
climbing modes                                       uses the new mode's rules. Filters and steps are
                                                     kept.
Commit that leaves the climbing modes                The climber stops at *E* + 1.
Commit inside the computation (a skipped pair tick)  Settings are read live, so a later step of the
                                                     computation can see the new values. Firmware
                                                     avoids it by keeping the epoch longer than the
                                                     computation.
Clock fault or busy clock at the settle point        The cluster is left out of the pair.
Clock fault after the settle point                   The pair is kept for that cluster unless the other
                                                     half's settle point leaves it out. Its held code
                                                     enters ``H_f`` from the next pair tick.
Ceiling change during the computation                Seen at the next pair tick. The values of cycle
                                                     *E* + 1 are used throughout.
Ceiling cuts the top cluster in a half, so the       Every cluster is left out of the pair (rail
rail code moves                                      condition).
Ceiling cuts a crossing (target above ``C_c``)       ``hi_c`` bounds the target first. The crossing set
                                                     and ``e*`` are taken from the bounded targets.
Crossing needs the estimates and none arrive         Crossing up refused (parked), no crossing down,
                                                     the budget applies with ``D_R`` = 0.
Estimates while compute telemetry is stale           Taken as given. The proxy forms both through its
                                                     voltage map in either case (section 13).
``est_valid`` outside the wait, or after a stop      Ignored.
λ update after a pair end                            The strobe of one computation moves λ by *Z* + 4
                                                     (seen from *S* + 3, section 9.3), long before the
                                                     next computation samples it at *E* + 132.
Commit at epoch tick *E* with a price strobe in      A strobe in cycle *S* ≤ *E* completes with the old
the limiter (*S* from *E* − 2 to *E* + 1)            settings and history, and the history is cleared
                                                     at the end of *E* + 1. A strobe in *E* + 1 uses
                                                     the new settings and a clear history.
Limiter ceiling active in the cycle *S* of a price   Counts for that strobe. The cut flag clears at the
strobe                                               end of *S*. A commit leaves the flag unchanged.
Disable, safe point or reset during the              Abandoned. Clusters already written keep their
computation                                          values. No count, interrupt or event.
Proxy valid in the cycle of the settle point         Not in the window.
Proxy valid in the cycle of the epoch tick           In the window of the ending half.
Work tick at the settle point                        Loads the previous sample only.
===================================================  ==================================================

14.12 Settings
--------------

The climber is shipped with one set of settings for every workload and cap.
With them, on a steady workload and cap, every pair that ends after epoch 60
of the climb must reach at least 97 % of the optimum throughput under the cap.
Its own fields take these values at reset. The set was chosen from the ranges
of the chip's cluster parameters (512 to 1280 operations per cycle, 6 to
12 nF, usable rail 0.73 to 1.38 V) on a closed-loop model of the plant, never
from one workload's optimum. The limiter's fields below belong to the set,
because the budget and λ count from them, and firmware writes them. The
values and their reasons are given in the table below.

================  =========  ===========================================================
Field             Value      Reason
================  =========  ===========================================================
DELTA             4          ±0.04 GHz gives a pair work difference far above the count
                             quantisation at 512 operations per cycle, while the − half
                             at an entry top costs about 1 % of that cluster
STEP_MIN          1          The smallest step is δ
STEP_MAX          8          Steps of 4, 8, 16 and 32 codes cross 64 to 250 in 8 moves,
                             within the 12 pairs of the range target
FILT_K            2          Four-pair filter. The agreement rule keeps its lag from
                             moving a base
KAPPA             8          A pair that straddles a knee by x codes has an elasticity
                             of about x/(2δ), so κ = 1/8 turns one code of straddle
                             elastic and parks the − half at or above the knee
DEAD_BAND         160        1.7 to 4.2 % of one pair's G_T over the range of operations
                             per cycle. It keeps a crossing up from passing on a gain
                             that only just exceeds a rail price near 0, which lowered
                             heterogeneous workloads at a binding cap by 1 to 3 %
SETTLE_US         7          The computation ends about 2.3 µs after the pair tick, and a
                             32-code step crosses up to 6 entries: 1.7 µs of slew and a
                             2 µs relock. The window keeps 3 µs of a 10 µs epoch
T_SHIFT           5          One pair's ΔT at 1280 operations per cycle and 8 codes
                             stays inside 16 bits
P_SHIFT           0          One pair's ΔP is 40 to 250 units
LAMBDA_SHIFT      4          The cap rule then balances at λ = 10·μ, with μ in
                             operations per ns per W
LAMBDA_MIN        0          No price without a binding cap
LAMBDA_MAX        4000       Above 10·μ of the best cluster at the lowest voltage where
                             a cap can bind (μ of 38 to 240)
LAMBDA_CFG        3          At full rate λ moves by 1/8 of the error per pair. The
                             bound limits a large error and the adaptive shift
                             halves the move near the settling point, so the full
                             rate can be twice the fixed 1/16 needed without them,
                             and a cap change is met in fewer pairs
LAMBDA_SPAN       3          Three sign changes take the move to 1/64 of the error,
                             so the relay of one step's cost about the settling
                             point shrinks eightfold. Each further count costs one
                             more pair to return to full rate after a settled relay
LAMBDA_MOVE       128        The unhalved asks of grown steps at the cap, or the
                             unused headroom after a cap raise, can reach thousands
                             of budget units, several hundred of λ at full rate. At
                             128 a pair moves λ by at most a third of its lowest
                             settled value (10·μ with μ of 38), and λ still crosses
                             the settled range of 380 to 2400 in 16 pairs
GUARD0..2         LIMIT/128  The budget and λ count from LIMIT − GUARD. A wider band
                             costs throughput at every binding cap
================  =========  ===========================================================

The step budget keeps the fast window under the limit by the climber's own
steps, and the limiter's ceiling remains the backstop for changes in the
plant. SETTLE_US must cover the computation (section 14.8) and the slowest
transition, a rail raise across the largest step plus a relock, or the pairs
that follow a crossing are left out. The set assumes epochs of 10 µs,
CYCLES_PER_US at 400, PHASE_THR at its reset value and the fast window's reset
time constant (ALPHA0 and the shift of window 0 at their reset values). The
set also assumes PROXY_VMAP and the leakage table programmed for the chip's
regulator and clusters.

15 Log
======

The log keeps three records for firmware: how long each cluster and each rail
has spent at each V/F point, how much energy each rail and each cluster has
used, and a FIFO of events reported by the other units. It runs whether or not
CTRL.EN is set. Firmware reads it through the log windows of section 5.6 and
clears it through LOG_CLEAR.

In this section cycle *K* is a cycle in which the timebase's µs tick is high,
and a value named "in cycle *t*" is the value that the log sees in that cycle.
The request cycle *T* of a read is the first access cycle of the APB transfer,
and the answer cycle is the cycle with ``pready`` high.

15.1 Residency
--------------

Each cluster has 32 residency counters, one per compute V/F entry, held in one
single-port RAM of 256 words by 32 bits. The counter of cluster *c* and entry
*i* is read at 0x800 + 4(32\ *c* + *i*). At each µs tick every cluster adds
one to exactly one of its counters. The entry is the lowest compute entry
whose FCODE is at least the cluster's acknowledged frequency code, or entry 31
when there is none. The acknowledged codes and the compute table are those of
the tick cycle *K*. Counters are 32 bits wide and wrap at 2\ :sup:`32`.

The increments are made by read-modify-write in a window of 20 cycles, from
*K* + 1 to *K* + 20. Slot *s* of the window is cycle *K* + 1 + *s*. The
window holds 16 RAM accesses and four free slots, as the table below shows.
Because CYCLES_PER_US is at least 20, one window always ends before the next
begins.

======  ==========================  ======  ==========================
Slot    RAM access                  Slot    RAM access
======  ==========================  ======  ==========================
0       read, cluster 0             10      read, cluster 4
1       read, cluster 1             11      read, cluster 5
2       write, cluster 0            12      write, cluster 4
3       write, cluster 1            13      write, cluster 5
4       free                        14      free
5       read, cluster 2             15      read, cluster 6
6       read, cluster 3             16      read, cluster 7
7       write, cluster 2            17      write, cluster 6
8       write, cluster 3            18      write, cluster 7
9       free                        19      free
======  ==========================  ======  ==========================

The write of cluster *c* is in slot 5⌊\ *c*/2⌋ + 2 + (*c* mod 2). A read of
a residency counter is made in cycle *I*, the first cycle at or after *T* that
is not a read or write slot of a window. Its answer cycle is *I* + 2, so the
read has 2 to 6 wait states. It returns the counter as written by every write
slot before *I*. A read therefore never meets a write of the same counter, and
a read in the free slot 4 sees the new counts of clusters 0 and 1 but not yet
those of clusters 2 to 7.

15.2 Rail residency
-------------------

Each rail has 32 residency counters in flops, one per entry of its own V/F
table. The counter of rail *r* and entry *i* is read at 0xC00 + 4(32\ *r* +
*i*), with *r* = 0 for the compute rail and 1 for the uncore rail. At each µs
tick each rail adds one to the counter of the lowest entry of its table whose
VCODE + LL_GUARD of that rail is at least the rail's acknowledged voltage
code, or entry 31 when there is none. The sum is taken on 9 bits, so it does
not wrap. The acknowledged codes, the tables and LL_GUARD are those of the
tick cycle *K*, and the counter changes at the edge that ends *K* + 1.
Counters are 32 bits wide and wrap at 2\ :sup:`32`.

A read has one wait state and returns the counter as it stands in cycle *T*,
which includes every tick up to cycle *T* − 2.

15.3 Energy
-----------

Ten accumulators of 48 bits add power once per sample. They are listed below.

===  ======================  ============================================
*k*  Accumulator             Added value
===  ======================  ============================================
0    Compute rail, measured  Compute rail power in each cycle with the
                             telemetry power valid
1    Uncore rail, measured   Uncore rail power in the same cycles
2+c  Cluster *c*, estimated  Proxy estimate of cluster *c* in each cycle
                             with that cluster's estimate valid
===  ======================  ============================================

The unit is the common power unit times one µs sample. Accumulators wrap at
2\ :sup:`48`. The low word of accumulator *k* (bits 31:0) is read at 0xD00 +
8\ *k* and the high word (bits 47:32 in bits 15:0, upper bits 0) at 0xD04 +
8\ *k*. Both reads have one wait state.

A low-word read returns the accumulator as it stands after every valid up to
cycle *T* − 1, and stores bits 47:32 of that same value in the accumulator's
own snapshot register. A high-word read returns that snapshot and changes
nothing. Reading the low word and then the high word of one accumulator
therefore gives one consistent 48-bit value, even when a carry crosses into
the high word between the two reads. A high-word read with no low read of that
accumulator since reset or the last energy clear returns 0. Each accumulator
has its own snapshot, so reads of different accumulators may be interleaved.

15.4 Event collector
--------------------

Each of the eight sources below presents at most one event per cycle. The
collector keeps a queue of four events per source and writes at most one
queue head per cycle into the FIFO, serving the sources in turn. Sources 0
and 5 to 7 receive a ready from the collector and hold an event that is not
taken.

======  ========  =====
Source  Unit      Ready
======  ========  =====
0       regs      yes
1       telem     no
2       proxy     no
3       limit     no
4       climb     no
5       therm     yes
6       droop     yes
7       dvfs      yes
======  ========  =====

Every event code is listed in the table below with its source and the
content of its INDEX and DATA fields (section 15.5). A field that the table
gives as 0 reads 0, and so do the DATA bits that it does not name. Rails are
numbered 0 for the compute rail and 1 for the uncore rail.

====  =================  ======  ========================  ==============================================
Code  Event              Source  INDEX                     DATA
====  =================  ======  ========================  ==============================================
0x01  EV_COMMIT          0       0                         0
0x02  EV_ENABLE          0       0                         0
0x03  EV_DISABLE         0       0                         0
0x04  EV_TABLE_ERR       0       0                         TABLE_ERR_INFO as written (0x0020 after a
                                                           commit)
0x10  EV_STALE           1       Rail                      0
0x11  EV_FRESH           1       Rail                      0
0x12  EV_OC              1       Rail                      0
0x20  EV_OVERRUN         2       Lowest cluster in DATA    [7:0] clusters that overran
0x21  EV_CAL_BOUND       2       Flags that rose in the    New scale
                                 update, [0] SCALE_MIN,
                                 [1] SCALE_MAX
0x30  EV_CEIL_ON         3       0                         [7:0] ceiling after the activating fall
0x31  EV_CEIL_OFF        3       0                         [7:0] ceiling before the release
0x40  EV_PAIR_DISCARD    4       0                         [7:0] 0xFF, [15:8] sign pattern of the pair
0x41  EV_PHASE_CHANGE    4       Lowest flagged cluster    [7:0] clusters flagged by the halves test,
                                                           [15:8] by the pair-to-pair test
0x42  EV_PAIR_SKIP       4       Half (0 +, 1 −)           [7:0] clusters left out at this point,
                                                           [15:8] those of them with a clock fault (0
                                                           for a half without a settle point)
0x43  EV_CLIMB_START     4       MODE                      SEED
0x50  EV_THERM_THROTTLE  5       Zone                      [7:0] ceiling after the entry
0x51  EV_THERM_TRIP      5       Sensor                    [9:0] the sensor's code
0x52  EV_THERM_RELEASE   5       Zone                      [9:0] zone temperature
0x53  EV_THERM_STALE     5       Zone                      [9:0] zone's held temperature
0x60  EV_DROOP           6       Cluster                   The cluster's DROOP_COUNT (section 11.7)
0x70  EV_REG_RETRY       7       Rail                      [15:8] acknowledged code, [7:0] commanded code
0x71  EV_REG_FAULT       7       Rail                      [15:8] acknowledged code, [7:0] commanded code
0x72  EV_SAFE_ENTER      7       0                         [4:0] causes, as listed below
0x73  EV_SAFE_EXIT       7       0                         0
0x74  EV_CLK_FAULT       7       Cluster                   [15:8] FCODE_ACK, [7:0] requested code
0x75  EV_UNEXP_ACK       7       Cluster, or 8 + rail      0
0x76  EV_CLK_TRANS       7       Cluster                   [15:8] effective code, [7:0] acknowledged
                                                           code
====  =================  ======  ========================  ==============================================

The DATA of EV_SAFE_ENTER has one bit for each cause that holds the safe
point in the cycle it is entered, as listed below. Several bits can be set.

===  ========================================================
Bit  Cause
===  ========================================================
0    Start-up, from the enable to STATUS.RUNNING
1    Disable, and the disabled state that follows
2    Exhausted regulator retries, until FAULT_CLEAR
3    CTRL.SAFE_REQ
4    Thermal trip
===  ========================================================

An event of a source without a ready is taken in the cycle it is presented.
A unit presents at most one event per cycle, so the events that one cause
raises together, such as EV_COMMIT and EV_TABLE_ERR of a commit (section 5.3),
are presented in separate cycles in the unit's own order, and each is handled
by the rules below.
The ready of source *s* is high in cycle *t* + 1 when queue *s* holds fewer
than four events at the end of cycle *t*, or when the FIFO holds 128 entries
in cycle *t*. It is low in every reset cycle and in the first cycle after
reset (section 15.8). An event of source *s* is taken in a cycle with its
ready high. While the ready is low the unit keeps presenting the same event
and chooses no new one. Its later events wait in its own pending slots and
are chosen in the unit's own order once the held event is taken. The slots
and the order of the register file are given in section 5.3, and those of
the sequencer in section 10.8. In the rules
of sections 11.7 and 12.6 an event is then sent in the first cycle in which
the unit's output is empty or taken, and its data is read in that cycle.

An event taken from source *s* in cycle *t* is handled by the first rule that
applies:

1. LOG_CFG.EVENT_MASK bit *s* is 0 in cycle *t*. The event is ignored.
2. A LOG_CLEAR with the event bit acts in cycle *t*. The event is ignored.
3. Queue *s* holds four events in cycle *t* and its head is not written in
   cycle *t*. The event is dropped.
4. Otherwise the event is stored at the tail of queue *s* at the end of cycle
   *t*, together with the TIMESTAMP of cycle *t*.

Mask bits 15:8 have no source. An ignored event is neither logged nor
counted.

In cycle *t* the collector writes one queue head into the FIFO when some queue
holds an event, the FIFO holds fewer than 128 entries, no event clear acts and
no head refill (section 15.5) uses the RAM. The queue written is the first
that holds an event in the order *p* + 1, *p* + 2, ..., *p* + 8, taken modulo
8, where *p* is the source written last. *p* is 7 after reset and after an
event clear, so source 0 comes first. The head leaves its queue at the end of
cycle *t*, and the entry counts in the FIFO from the end of cycle *t*. An
event taken in cycle *t* is written in cycle *t* + 1 at the earliest. Events
of one source are written in the order they were taken. While the FIFO is
full the queues keep their events, and they are written once pops make room.

While the FIFO has room, a queue that holds an event is written after at most
seven writes from other queues. A head refill takes at most one cycle in
three, because each pop ends an APB transfer of at least three cycles, so the
queue is written within 12 cycles. A source without a ready (1 to 4)
therefore loses no event while the FIFO has room as long as it presents at
most 4 + ⌊\ *n*/12⌋ events in any *n* consecutive cycles. A source with a
ready can lose an event only in a cycle that follows one in which the FIFO
held 128 entries, because only then is its ready high with a full queue. Past the bound, the newest event of the
full queue is dropped by rule 3.

Each dropped event adds one to LOG_DROP at the end of its cycle, so several
drops in one cycle add their number. LOG_DROP saturates at 0xFFFF and is
cleared only by reset. In the cycle after a drop the log raises
IRQ_STATUS.LOG_OVERFLOW, which is then set at the end of that cycle.

15.5 Event FIFO
---------------

The FIFO holds 128 entries of 64 bits in one single-port RAM of 128 words. An
entry has the format below.

=======  ===========  ===============================================
Bits     Field        Content
=======  ===========  ===============================================
63:32    TIMESTAMP    TIMESTAMP in the cycle the event was presented
31:28    SOURCE       Source number (section 15.4)
27:20    CODE         Event code
19:16    INDEX        Cluster, rail or zone index of the event
15:0     DATA         Event data
=======  ===========  ===============================================

The oldest entry is kept in a head register in front of the RAM. Firmware
reads the low word (bits 31:0) at 0xE00 and the high word (bits 63:32) at
0xE04. The entry count is read at 0xE08 in bits 7:0 (0 to 128). It counts
entries in the FIFO, not events waiting in the slots. Each of these reads has
one wait state and returns the FIFO as it stands in the request cycle *T*.

A read of 0xE04 pops the entry at the end of its answer cycle *T* + 1, the
edge that completes the transfer, provided that the FIFO held an entry in
cycle *T*. Reads of 0xE00 do not pop, so the low word may be read any number
of times before the high word.

When the FIFO is empty in cycle *T*, both head words read 0, a read of 0xE04
pops nothing, and no error is returned. No event code is 0, so a low word of 0
marks an empty FIFO.

A pop in cycle *t* with more than one entry reads the next entry from the RAM
in that cycle (the head refill), so no event is written in cycle *t*. The next
head is in place at the end of cycle *t* + 1, before the next APB request can
arrive. A pop with one entry and a write in the same cycle leave one entry,
the new one. A pop of a full FIFO makes room from cycle *t* + 1, so the next
queue head is written in cycle *t* + 1 at the earliest.

15.6 Clear
----------

LOG_CLEAR reaches the log as a one-cycle pulse in the cycle after the write
completes. Call that cycle *X*. Each bit acts alone, and bits written together
act in the same cycle.

===  =========  =======================================================
Bit  Name       Effect in cycle *X*
===  =========  =======================================================
0    RESIDENCY  Every cluster and rail residency counter reads 0 from
                cycle *X* + 1. A tick in cycle *X* or earlier is lost,
                including the writes of its window that come after *X*.
1    ENERGY     Every accumulator and snapshot is 0 from cycle *X* + 1.
                A valid in cycle *X* or earlier is lost.
2    EVENTS     The FIFO and every queue are emptied and *p* is set to
                7. Writes and events of cycle *X* are discarded and
                not counted as drops. LOG_DROP is kept.
===  =========  =======================================================

After a clear every counter and accumulator therefore holds exactly the ticks
or samples of the cycles after *X*. A clear never meets an APB read of the
log, because cycle *X* is the setup cycle of the next transfer at the
earliest, so that its request cycle is *X* + 1 or later.

15.7 Register access
--------------------

Every mapped log offset answers a read with read data and no error, with the
wait states below.

=======================  ===========================  ==============
Offsets                  Content                      Wait states
=======================  ===========================  ==============
0x800 to 0xBFC           Residency                    2 to 6
0xC00 to 0xCFC           Rail residency               1
0xD00 to 0xD4C           Energy                       1
0xE00, 0xE04             FIFO head                    1
0xE08                    FIFO entry count             1
0xD50 to 0xDFC           (unmapped)                   0, ``pslverr``
0xE0C to 0xFFC           (unmapped)                   0, ``pslverr``
=======================  ===========================  ==============

A read of an unmapped log offset and every write to the windows complete with
``pslverr``, read data 0, no wait state and no change of state. The log never
needs the cut-off of section 3.1.

15.8 Reset
----------

Reset empties the FIFO and the queues, sets *p* to 7 and sets every residency counter, rail
residency counter, accumulator, snapshot and LOG_DROP to 0. The RAMs are not
written at reset. A counter word that has not been written since reset or
the last residency clear reads 0. The first µs tick after reset is counted.

The readies of sources 0 and 5 to 7 are low in every cycle in which ``rst_n``
is low, the first included, and in the first cycle after reset. No event is
therefore taken from the register file or the thermal, droop or sequencer
unit while either side is in reset, and an event that such a unit holds when
reset begins is lost with the rest of its state. The queue state is cleared only at the edge that
ends the first reset cycle, so the readies are gated by ``rst_n`` within the
cycle, as ``pready`` is (section 3.1). Events of sources 1 to 4 in a reset
cycle are ignored.

15.9 Meetings
-------------

The outcomes of requests that meet in one cycle are given below.

=====================================================  ==========================================
Meeting                                                Outcome
=====================================================  ==========================================
Residency read and a window write of the same          Never in one cycle. The read sees the
counter                                                writes of earlier slots only.
Rail residency read in the cycle before the            The value before the increment.
increment edge
Energy read in the cycle of a valid                    The value without that valid.
Events of several sources in one cycle                 All stored, written in turn from *p* + 1.
Event from a source whose full queue is written in     Stored in the freed place.
the same cycle
Event arriving while the FIFO holds 128 entries        Stored when its queue has room, else
                                                       dropped.
Pop of a FIFO with one entry and a write               The written entry becomes the head.
Pop of a FIFO with more than one entry                 Head refill. No write in that cycle.
Head read of an empty FIFO while an event is written   Reads 0 and pops nothing, also when the
                                                       entry is in the FIFO by the answer cycle.
Pop of an empty FIFO                                   Reads 0, nothing changes.
Clear and a tick, valid or event in the same cycle     The clear wins (section 15.6).
LOG_CLEAR and an APB read of the log                   Cannot meet.
=====================================================  ==========================================

16 Errors
=========

Every error has a defined response, listed below.

========================================================  ==================================================
Condition                                                 Response
========================================================  ==================================================
Unmapped address, write to read-only, table write         ``pslverr``, no state change
while enabled
Enable with an illegal table or safe point, or with no    Enable refused, TABLE_ERR_INFO, interrupt
usable compute entry
Commit while enabled that leaves no usable compute entry  TABLE_ERR_INFO bit 5, interrupt, safe grants and
                                                          compute code 255 until a commit restores one
Rail telemetry stale                                      Status, interrupt, event; compute falls back to the
                                                          proxy, uncore holds its last value
Regulator acknowledge timeout                             Retry; after the last retry, safe point; a timeout
                                                          at start-up or in the safe point is a final fault
Acknowledge with nothing outstanding                      Ignored, counted, interrupt
Clock acknowledge timeout                                 Cluster held at the higher code, no new request,
                                                          partial safe point if one is entered, interrupt
Overcurrent alert                                         Overcurrent ceiling, throttle, interrupt, event
Thermal trip                                              ``emergency_shutdown`` until reset, safe point
Activity batch replaced before its round takes it         Newer batch kept, OVERRUN counted, interrupt,
                                                          event
Workload phase change inside a climber pair               That cluster's pair discarded, rail term dropped
                                                          for all, PAIR_DISCARD, interrupt, event
Clock transition in flight or clock fault at the settle   Cluster left out of the pair, event
point
Commit inside a climber pair                              Pair discarded for every cluster, interrupt, event
Event taken into a full source queue (FIFO full, or a      Newest event dropped, LOG_DROP counted,
burst past the bound of section 15.4)                     LOG_OVERFLOW interrupt
All sensors of a monitored zone stale                     Zone held at THERM_FLOOR until a fresh sample
========================================================  ==================================================

17 Integration
==============

17.1 Clock tree balance
-----------------------

The SoC must balance its clock tree to the sinks of this block. The SoC flops
that drive the inputs of ``lyr_pmc`` and capture its outputs must then see
the same clock insertion delay as the flops inside the block, within the
spread of the block's own tree, and the port timing below holds only under
that rule. The block is timed with every port delay counted from the clock at
one sink of its own tree, so the launch and capture follow the tree at each
corner.

The table below gives the values that the port constraints assume, at
400 MHz (2,500 ps).

==================================  ==============  ========================================
Quantity                            Value           Note
==================================  ==============  ========================================
Input and output delay, maximum     1,060 ps        40 % of the cycle on the SoC side, plus
                                                    the tree spread
Input and output delay, minimum     65 ps           5 % of the cycle, less the tree spread
``rst_n`` input delay, maximum      310 ps          From a reset synchronizer flop placed
                                                    beside the block, plus the tree spread
Tree spread                         60 ps           Routed spread of the block's tree at
                                                    the slow corner, 51 to 58 ps
==================================  ==============  ========================================

A SoC flop may sit anywhere in that spread, so the spread is taken from the
hold budgets and added to the setup budgets. It must be measured again
whenever the block's clock tree changes. A SoC that cannot balance its tree
to these sinks must add the difference to the port budgets, and the block
must be timed again.
