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

The table below lists the units. Units marked *planned* are specified here but
are not part of the present build. Register fields for planned units exist and
hold their values, and the UNITS register shows which units are present.

======================  ==================================================  =========
Unit                    Function                                            Build
======================  ==================================================  =========
``lyr_regs``            APB4 register file, shadow and active copies,       present
                        tables, interrupt status
``lyr_timebase``        Microsecond tick, epoch tick, pair phase,           present
                        timestamp
``lyr_telem``           Rail sample ingest, median of three, rail power,    present
                        staleness, overcurrent fast path
``lyr_limit``           Three power windows, current filter, headroom,      present
                        λ, frequency ceiling
``lyr_arb``             Minimum over frequency requests, rail targets       present
``lyr_dvfs``            Rail and clock transition sequencing                present
``lyr_droop``           Droop detection, stretch and throttle               planned
``lyr_proxy``           Activity-based power estimate                       planned
``lyr_climb``           Perturbation climber                                planned
``lyr_therm``           Thermal zones, throttling, trip                     planned
``lyr_log``             Residency, energy, event FIFO                       planned
======================  ==================================================  =========

While a unit is planned, its outputs inside the block take the value that means
no limit and no event: a frequency request or ceiling of 255, no trip, no droop,
no stretch and throttle level 0 at the pins, and ``emergency_shutdown`` low.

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
state: ``pready`` is high in the first access cycle. Read data and the error
response of such a transfer are taken in the setup cycle (``psel`` high,
``penable`` low) and presented in the access cycle. A read therefore returns
the register value of the setup cycle. A counter that increments in the setup
cycle or later is read without that increment.

A write takes effect at the clock edge that ends the access phase. Byte lanes
whose ``pstrb`` bit is low are left unchanged, also for write-one-to-clear and
write-one-to-set fields. ``pprot`` is not checked. Reads and writes of
reserved bits read 0 and are ignored.

Reads of the log windows (section 5.6) may insert up to 8 wait states. A
read the log has not answered after 8 wait states completes with ``pslverr``
and read data 0. Writes to the log windows complete with ``pslverr`` and no
wait state. While the log is planned, every access to those windows completes
with no wait state, read data 0 and ``pslverr`` high.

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
and sensor valids are ignored. Outputs reset to idle: no stretch, throttle 0,
``freq_req`` low, ``freq_code`` at the SAFE.FCODE reset value, no regulator
command, ``irq`` and ``emergency_shutdown`` low. Every register takes its reset
value. After reset the controller is disabled and commands nothing, and both
rails are stale (section 8.2).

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
0x098       CLIMB_PAIRS          RO    Completed climber pairs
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
0x148       LAMBDA_CFG           SH    λ integration shift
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
0x1B0       PROXY_VMAP           SH    Voltage map while stale
0x1B4       PROXY_CAL            SH    Calibration interval and step
0x1B8       PROXY_SCALE_RANGE    SH    Calibration scale bounds
0x1BC       PROXY_BASE           SH    Base power of the rail estimate
0x1C0       LOG_CFG              SH    Event mask
0x1C4       PROXY_LEAK           SH    Leakage table grid
0x1C8       PROXY_DYN            SH    Activity shift, calibration dead band
0x1CC       CLIMB_CFG3           SH    Binary point of λ in the step rule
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
offset from 0x100 to 0x1CC. Offsets between 0x200 and 0x2FC that have no SH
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

Both reset to 0. ``irq`` is the OR of IRQ_STATUS and IRQ_ENABLE, registered,
so it follows a change of either by one cycle. The status bits are set by the
events below.

=====  ==============  ====================================================
Bit    Name            Set when
=====  ==============  ====================================================
0      TABLE_ERR       An enable is refused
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
                    below uncore entry 0. Written at each refused enable,
                    cleared at a successful one.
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
                    of the present or last pair, [24] pair in progress
CLIMB_PAIRS         [15:0] completed pairs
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
- SAFE.VCODE_U is at least ``vcode`` of uncore entry 0.

If every test passes, CTRL.EN and STATUS.ENABLED are set. Otherwise CTRL.EN
stays 0, TABLE_ERR_INFO records the failing tests, IRQ_STATUS.TABLE_ERR is set
and the tables are writable again. Either way the outcome is visible to the
next APB transfer, even one whose setup cycle is the check cycle. The units see
the enable from the cycle after the check. A write of CTRL also writes
SAFE_REQ, whatever the outcome of the check. Writing CTRL.EN = 1 while enabled has no effect. Writing
CTRL.EN = 0 disables the controller at once (section 10.5).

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
LAMBDA_CFG          3:0      LAMBDA_SHIFT              4         λ integration shift
LAMBDA_RANGE        15:0     LAMBDA_MIN                0         λ lower clamp
LAMBDA_RANGE        31:16    LAMBDA_MAX                FFFF      λ upper clamp
CEIL_CFG            3:0      STEP_SHIFT                4         Ceiling step shift
CEIL_CFG            7:4      STEP_MAX                  8         Largest ceiling step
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
QUIET               15:0     QUIET                     1200      Quiet period, 16 cycles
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
CLIMB_CFG0          19:16    RAIL_SHIFT                0         Rail term shift
CLIMB_CFG0          31:24    KAPPA                     4         Elasticity bound, 1/64 units
CLIMB_CFG1          15:0     SEED                      ACE1      LFSR seed
CLIMB_CFG1          25:16    SETTLE_US                 5         Settle interval, µs
CLIMB_CFG2          5:0      T_SHIFT                   0         Throughput scale shift
CLIMB_CFG2          13:8     P_SHIFT                   0         Power scale shift
CLIMB_CFG2          23:16    PHASE_THR                 10        Phase band widening, 1/256 units
CLIMB_DEAD          15:0     DEAD_BAND                 0         Step dead band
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
CLIMB_CFG3          3:0      LAMBDA_SHIFT              8         Binary point of λ in the step rule
==================  =======  ========================  ========  ===================================

Reset values in the table are hexadecimal. Timer fields marked "16 cycles"
count units of 16 clock cycles (40 ns at 400 MHz). LEAK_V_BASE is a 12-bit
voltage sample code and LEAK_T_BASE a 10-bit temperature code. CAL_DEAD is in
the common power unit.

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

An event entry is 64 bits. The low word holds the source in bits 31:28, the
event code in bits 27:20, the unit index in bits 19:16 and the data in bits
15:0. The high word holds the µs timestamp. Source numbers and event codes
are given in section 15.

A read may insert up to 8 wait states (section 3.1). Every other offset of
the windows, and every write to them, completes with ``pslverr`` and read
data 0. While the log is planned, every access to 0x800 to 0xFFC completes
with ``pslverr`` and read data 0.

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
APB read of a counter in the cycle it increments      The value before the increment.
IRQ_ENABLE written in the cycle a status bit is set   ``irq`` follows both one cycle later.
====================================================  ========================================

7 Timebase
==========

The timebase counts ``clk`` cycles. ``us_tick`` is high for one cycle every
C cycles, where C is the active CYCLES_PER_US (values below 20 act as 20,
because the telemetry and limiter sequences take up to 16 cycles a µs). The
first tick is high in the C-th cycle after reset is released. The TIMESTAMP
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
sets IRQ_STATUS.STALE and logs an event (stale or fresh, with the rail
index).

8.3 Overcurrent
---------------

Each ``oc_alert[r]`` is registered once. The registered compute alert drives
the overcurrent ceiling: the ceiling is OC_FCODE while the registered alert is
high and for OC_HOLD_US µs ticks after it falls, and 255 otherwise
(STATUS.OC_ACTIVE shows which). The same registered alert reaches the throttle
merge of the droop unit, so that the pins answer within 4 cycles. A rising
registered alert sets IRQ_STATUS.OC_COMPUTE or OC_UNCORE and logs an event in
the cycle after it rises. The uncore alert has no other effect.

8.4 Latency
-----------

With T the cycle of a µs tick, the medians' snapshot is taken in cycle T and
the power valid is high in cycle T + 5. The snapshot includes every sample
whose valid was in cycle T − 1 or earlier, and not a sample in cycle T. The registered overcurrent alert and the
overcurrent ceiling follow the pin by one cycle. The overcurrent ceiling does
not depend on CTRL.EN. The interrupt status bit of a
rising alert is set at the edge after the registered alert rises, so it reads
set from the second cycle after the pin.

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

Window *i* (0 fast, 1 mid, 2 slow) accumulates x every µs. After 2\ :sup:`s`
samples, where s is SHIFTi clamped to 0 to 10, it takes the mean
``m = acc >> s``, clears the accumulator and updates

``d = m − y``, ``q = (ALPHAi × |d| + 2^15) >> 16``, ``y ← y + q`` if d ≥ 0,
else ``y ← y − q``.

Every window value starts at 0 after reset and runs whether or not the
controller is enabled. A commit restarts every window's sample count and
accumulator (the window values are kept), so that a changed SHIFTi never
averages samples taken under the old one. The sample of the commit's own µs
is the first of the new interval. The time constant is 2\ :sup:`s` / (ALPHAi / 65536) µs.
The current filter uses window 0's s and α on the compute rail's median
current, snapshotted at the same µs tick as the power, with the same update.

9.3 Headroom and λ
------------------

The headroom is ``h = min over i of (LIMITi − yi)``, a signed 19-bit value.
The tightest window *t* is the window of that minimum, the lowest index on a
tie. The current headroom is ``ILIMIT − i_filt``.

While enabled, at each epoch tick the limiter updates

``λ ← clamp(λ + ((yt − (LIMITt − GUARDt)) >>> LAMBDA_SHIFT), LAMBDA_MIN, LAMBDA_MAX)``

with an arithmetic (floor) shift and the window values of the last µs before
the tick. The clamp is min(max(sum, LAMBDA_MIN), LAMBDA_MAX), so LAMBDA_MAX
wins if the range is empty. At a commit's epoch tick the update uses the
LAMBDA_SHIFT, LAMBDA_MIN and LAMBDA_MAX active before the commit. While
disabled, λ follows the present LAMBDA_MIN. λ is 0 after reset and set to LAMBDA_MIN while disabled.

9.4 Frequency ceiling
---------------------

The ceiling is evaluated once per µs, after that µs's window updates, while
the controller is enabled. It uses four channels: the three windows with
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
                                    over the hot channels. An inactive ceiling
                                    becomes active and starts from the arbiter's
                                    highest grant without the limiter ceiling. The ceiling never goes below
                                    CEIL_FLOOR.
No channel hot, any channel over    Hold.
No channel over                     Rise by one code every RISE_US µs. When a rise
                                    would take the ceiling above that same highest
                                    grant, the ceiling releases instead.
==================================  ===============================================

An inactive ceiling reads 255. The ceiling is inactive while the controller is
disabled. Activation and release each log an event.

A fall sets the ceiling to max(CEIL_FLOOR, b − step), where b is the present
ceiling, or the highest grant when the ceiling is inactive. An active ceiling
falls again only when at least FALL_US µs have passed since its last fall (0
acts as 1), and holds in the µs between. The activating fall is never held
back, and a release restarts the count. The spacing lets a frequency cut
reach the sampled power before the next cut, because a relock and the
telemetry take several µs, and a ceiling that fell every µs would cut far past
what the cap needs. The rise count
restarts whenever a channel is over. RISE_US of 0 acts as 1. The overshoots
are tracked only while enabled, are cleared while disabled, and include the
present µs. Disabling with the
ceiling active releases it.

The table below gives the limiter's latencies, with V the cycle of the
telemetry power valid and E the cycle of an epoch tick.

=====================================  ==========
Output                                 Cycle
=====================================  ==========
Total power                            V + 1
Windows 0, 1, 2 (when due)             V + 6, 7, 8
Current filter                         V + 9
Headroom and current headroom          V + 12
Ceiling and its active flag            V + 15
λ                                      E + 3
=====================================  ==========

Note that the ceiling acts on every window, so a mid or slow limit below the
fixed point's power is enforced in fixed mode too. The margin term O >> 2
keeps the ceiling falling after a large cap step until the sample is well
below the limit, so that the lagging fast window crosses the limit within two
time constants.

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
all, every grant is SAFE.FCODE and the compute target is 255. While the safe point is active the compute target is the larger of
SAFE.VCODE_C and that value. The uncore target is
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

An issue drives ``reg_cmd_valid`` with ``reg_vcode = D`` and ``reg_slew`` from
RAIL_CFG, increments n, and starts a timeout of
``16 × (TMO_BASE + |D − A| × TMO_CODE)`` cycles.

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

The drain timer is loaded with ``16 × DRAIN`` cycles at every issue, every
acknowledge and every abandonment of the rail and counts down every cycle. When it reaches 0 with no
command in flight, n is cleared. A new code is therefore sent only when every
issue has been answered or DRAIN has passed since the rail's last issue or
acknowledge. DRAIN must exceed the latest acknowledge the regulator can give,
so that a late answer to a retried command is never taken for the next one.

10.3 Clock channels
-------------------

Each cluster keeps its acknowledged code F, its effective code E, its VCO code
V with a known flag, and any request in flight with its code Q and effective
code Qe. The held code is max(E, Qe) while a request is in flight and E
otherwise. The wanted code is the effective code of a request for the
channel's goal T (below), which the arbiter covers in the compute target, so
that a grant whose effective code is one above it is not left waiting for a
rail that never rises.

The effective code of a request for q is:

- ceil(V / 2\ :sup:`k`) when V is known and q = V >> k for the smallest such k
  in 0 to 3 (a hop),
- q when V is known and no such k exists (a relock),
- q when V is unknown and q ≥ 128, because no hop can then reach q,
- q + 1 when V is unknown and q < 128.

After the acknowledge of a relock, V becomes q and known. After any
acknowledge of a request with q ≥ 128, V becomes q and known.

The goal T of a channel is its grant G, or G − 1 when G is not 0 and the
effective code of G is above the ``fcode`` of the highest usable compute entry
(the table top with an unknown VCO code, for example). Every channel forms its
wanted code, faulted and busy ones included. The table-top lookup follows an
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

The decrease that follows a hop is a relock, so repeated hops by 3 cannot
loop when no shift fits the grant.

A request uses the hop timeout (HOP_TMO cycles) when its effective code comes
from a hop and the relock timeout (16 × RELOCK_TMO cycles) otherwise. At the
acknowledge F takes Q, E takes Qe, ``freq_req`` falls in the next cycle, and
the channel logs the transition. A ``freq_ack`` that rises while
``freq_req`` is low is unexpected: it is counted in CLK_UNEXP and sets
IRQ_STATUS.UNEXP_ACK.

When the timeout expires first, the cluster takes a clock fault: it keeps
``freq_req`` high with the same code, holds max(E, Qe), gets no new request,
and sets IRQ_STATUS.CLK_FAULT. A late acknowledge completes the request as
above. A FAULT_CLEAR is remembered by a faulted channel and clears its fault
once ``freq_req`` and ``freq_ack`` are both low.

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
the request falls. STATUS.QUIET is set meanwhile.

Once the table-top lookup has been current for 8 consecutive cycles, it
counts every cluster without a clock fault at the top
compute ``fcode`` with an unknown VCO code, and every rail at code 0, and
enters the safe point (start-up). A faulted cluster keeps its codes. Once
every cluster without a clock fault rests at its goal for SAFE.FCODE and every
rail without a final fault has acknowledged its target, STATUS.RUNNING is set
and the sequencer follows the arbiter.

STATUS.SAFE is set from reset, while disabled, during the quiet period and at
start-up, and the sequencer applies SAFE.FCODE to the grants itself in that
state. RUNNING is set once the start-up safe point has held for 8 cycles,
which covers the arbiter latency. Every enable sets both rails to code 0.
Clusters without a clock fault are set to the top compute ``fcode`` (of the
highest entry whose guarded code is at most 255) with an unknown VCO code.

Writing CTRL.EN = 0 enters the safe point and clears STATUS.RUNNING. Once the
safe point has held for 8 cycles the sequencer holds and issues nothing more.
A disable during the quiet period, or before start-up has issued its first
command, returns to the disabled state at once and commands nothing, because
nothing has been commanded since the enable.
An enable written before that waits for it. Acknowledges are ignored only
during the quiet period. While disabled they count as unexpected.

After reset every cluster's acknowledged, effective and held code is the reset
value of SAFE.FCODE (0x10).

10.6 Throttle bridge and droop deferral
---------------------------------------

The sequencer asks the droop unit for throttle level BRIDGE_LEVEL on a cluster
from an urgent decrease request without a hop until its acknowledge
(``droop_bus.bridge_req[c]``). The droop unit's throttle pins show the higher
of its own level, the overcurrent level and the bridge level. While the droop
unit is planned, the bridge request is visible on that interface signal only
and the pins stay at 0.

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
Drain after the last issue or acknowledge             16 × DRAIN + 2 to + 17
Quiet period                                          16 × QUIET + 1 to + 16
====================================================  ==========================

N is TMO_BASE + \|D − A\| × TMO_CODE. Increases wait until the table lookup at
the compute floor is current, 2 to 4 cycles after the floor changes.

11 Planned units
================

The rules below fix the behaviour of the planned units where it bears on the
present build and on the design review.

11.1 Droop response
-------------------

Each cluster's ``tmargin`` is registered and compared with DROOP_THRESH.
Droop starts when the code is below the threshold and ends when it is at least
DROOP_THRESH + DROOP_HYST and DROOP_HOLD cycles have passed since it started.
``stretch_req`` is high from the second cycle after a code below the threshold
reaches the pin, while DROOP_STRETCH is set. The throttle jumps to DROOP_LEVEL
while DROOP_THROTTLE is set and ramps down one level per DROOP_RAMP cycles
after droop ends. The throttle pins show the highest of this level,
OC_LEVEL while the registered compute alert is high, and the bridge level.

11.2 Power proxy
----------------

The proxy estimates each cluster's power from its activity counts, the rail
voltage and a leakage table, and the compute rail as the cluster sum times a
calibration scale plus BASE_POWER. While the compute rail is stale it uses the
higher of the acknowledged and the outstanding voltage code through the
voltage map, so that an unacknowledged raise is never underestimated.
Calibration is frozen while the compute rail is stale.

11.3 Climber
------------

The climber perturbs the eight clusters in + and − epochs of a pair with an
LFSR sign pattern. It pulls a base code down only to the lowest of the
limiter, thermal and overcurrent ceilings and FMAX, never to its own − half.
A cluster whose clock transition is still in flight at the settle point, or
that has a clock fault, is left out of the pair. A commit inside a pair
discards the pair. A phase change is detected by a band test on the
throughput ratio of the two halves and discards that cluster's pair.

11.4 Thermal
------------

A zone's temperature is the highest fresh sensor mapped to it. A zone above
its threshold lowers its cluster's ceiling one step per STEP_US µs and raises
it below the threshold less the hysteresis. A fresh sensor at or above TRIP for
TRIP_COUNT consecutive samples asserts ``emergency_shutdown`` until reset and
enters the safe point.

11.5 Log
--------

The log counts residency per cluster and V/F point, accumulates energy, and
keeps a 128-entry event FIFO readable through the windows of section 5.6. A
full FIFO drops the newest event, counts it and sets LOG_OVERFLOW.

12 Errors
=========

Every error has a defined response, listed below.

========================================================  ==================================================
Condition                                                 Response
========================================================  ==================================================
Unmapped address, write to read-only, table write         ``pslverr``, no state change
while enabled
Enable with an illegal table or safe point                Enable refused, TABLE_ERR_INFO, interrupt
Rail telemetry stale                                      Status, interrupt, event; compute falls back to the
                                                          proxy, uncore holds its last value
Regulator acknowledge timeout                             Retry; after the last retry, safe point; a timeout
                                                          at start-up or in the safe point is a final fault
Acknowledge with nothing outstanding                      Ignored, counted, interrupt
Clock acknowledge timeout                                 Cluster held at the higher code, no new request,
                                                          partial safe point if one is entered, interrupt
Overcurrent alert                                         Overcurrent ceiling, throttle, interrupt, event
Thermal trip                                              ``emergency_shutdown`` until reset, safe point
========================================================  ==================================================
