============================
Svir-IMC Partition Regulator
============================

1 Design
========

``svr_qos`` meters each partition's host dispatch slots and background
lines with two buckets per partition. It tells ``svr_hif`` per partition
whether a grant is allowed and at which priority, and gives the copy
engines and the sweep the level of every background bucket and whether it
is full. The grant itself is made by the dispatcher in ``svr_hif``
(``svr_hif_grant``), which ranks in-share partitions ahead of excess ones.
Every output is registered or is a simple function of a register and a
configuration bit, so the unit adds no logic to the dispatcher's grant path
or to the engines' start decision.

1.1 Ports
---------

The following table lists the ports. All run on ``clk_i`` with the active-low
asynchronous reset ``rst_ni``.

=======================  ===  ===========================================  ==========================================
Port                     Dir  Type                                         Meaning
=======================  ===  ===========================================  ==========================================
``csr_qos_part_i``       in   ``svr_part_cfg_t [NumPart-1:0]``             ``hard`` is read: 1 hard reservation,
                                                                           0 work-conserving share
``csr_qos_tok_i``        in   ``svr_part_tok_t [NumPart-1:0]``             host and background rate and depth
``hif_disp_valid_i``     in   ``logic``                                    first grant of a host line, one cycle
                                                                           after the grant
``hif_disp_op_i``        in   ``svr_lop_e``                                ``LopRead`` or ``LopWrite``, other codes
                                                                           take no token
``hif_disp_part_i``      in   ``logic [PartW-1:0]``                        partition of the grant
``hif_qos_want_i``       in   ``logic [NumPart-1:0]``                      partition has a line operation ready for
                                                                           a grant (read by the bound checker)
``qos_hif_allow_o``      out  ``logic [NumPart-1:0]``                      partition may be granted
``qos_hif_prio_o``       out  ``svr_prio_e [NumPart-1:0]``                 ``PrioShare`` with tokens, else
                                                                           ``PrioExcess``
``bg_charge_valid_i``    in   ``logic [NumBgSrc-1:0]``                     a source charges this cycle
``bg_charge_i``          in   ``svr_bgchg_t [NumBgSrc-1:0]``               partition and signed lines of the charge
``qos_bg_level_o``       out  ``logic signed [NumPart-1:0][BgLvlW-1:0]``   background level in lines
``qos_bg_full_o``        out  ``logic [NumPart-1:0]``                      level at DEPTH or above, or bucket off
``qos_csr_bg_sum_o``     out  ``logic signed [NumPart-1:0][SumW-1:0]``     lines charged per partition in the
                                                                           previous cycle, 14 bits
=======================  ===  ===========================================  ==========================================

The following table gives the background charge sources, one port index
each.

===============  =====  ===============================================  ===================================
Source           Index  Lines charged                                    Partition
===============  =====  ===============================================  ===================================
``BgSrcTier``    0      promotion and demotion start charges and         owner of the page
                        settlements
``BgSrcRpk``     1      repack start charges and settlements             owner of the page
``BgSrcAlloc``   2      free-list stack fills and spills                 partition whose list the line serves
``BgSrcRing``    3      sweep ring fills and spills                      partition of the ring
===============  =====  ===============================================  ===================================

2 Host Bucket
=============

Each host bucket holds a signed whole-token level and a 10-bit fraction. In
every cycle the rate is added to the fraction, and the carry out of the
fraction (``frac + rate`` shifted right by 10, at most 64 tokens) is
registered and added to the level in the next cycle. A bucket therefore
gains exactly RATE tokens every 1,024 cycles, spread evenly, and no divider
is needed. The level is capped at DEPTH after the gain, and the charge of
the cycle is then subtracted::

   level' = min(level + gain, DEPTH) - charge
   gain'  = (frac + RATE) >> 10
   frac'  = (frac + RATE) mod 1024

A bucket with RATE and DEPTH both 0 is off. It holds level, fraction and gain
at 0 and is always ready. Reset leaves every bucket off. A bucket whose DEPTH
is 0 and RATE is not never holds a token. A host bucket is charged one token
per line granted at ``PrioShare``, is ready at a level of at least 1, and
never falls below -1 (section 4).

3 Background Bucket
===================

The background bucket counts lines. It refills like the host bucket, at
RATE lines per 1,024 cycles, and its level is signed and 18 bits wide
(``BgLvlW``). Each source presents at most one charge per cycle, a signed
12-bit number of lines (``BgChgW``), and a negative charge is a refund. The
charges of one cycle are summed per partition and registered, and the sum
is paid in the next cycle, so the level shows a charge two cycles after it
is presented. The register keeps the engines' and the allocator's charge
paths away from the level arithmetic. The level is capped at DEPTH both
after the gain and after the charge, because a refund must never lift it
past DEPTH::

   level' = max(min(min(level + gain, DEPTH) - charge, DEPTH), -131072)

The bucket is full when its level is at DEPTH or above. ``qos_bg_full_o`` is
registered with the level. An off bucket (RATE and DEPTH both 0) has level 0
and is always full, which is the state one cycle after reset. During reset
the level is 0 and the bucket is not full, so nothing can start on it. The
floor of -131,072 lines is only reached by a source that ignores the start
rule below, and the level saturates there instead of wrapping.

The copy engines own the start rule. A move is charged at its start with the
lines that its layouts give (two lines per beat of the old layout and one
descriptor line), and starts only when the owner's level holds that charge
or the bucket is full. A bucket shallower than a move (DEPTH 64 against a
demotion's 129 lines, for example) therefore still starts the move, and
then falls below zero by at most the charge less DEPTH. At commit or abort
the engine charges or refunds the difference to the lines it actually read
and wrote. A move can thus take the level below zero by at most its own
start charge and settlement, and two engines that start on one partition
within the two cycles before the level shows the first charge can take it
down by one move each. Stack and ring lines are charged as they are moved
and never wait. Over a long run every partition is charged its background
rate and no more.

The registered per-partition sums also leave the unit on
``qos_csr_bg_sum_o``, and ``CNT_p_BG_LINES`` in ``svr_csr`` adds them, so the
counter equals the total that the bucket was charged, refunds subtracted.

4 Grant Class and Charging
==========================

The following table gives the outputs of partition *p*, where *ready* is the
registered ready bit of its host bucket.

=======================  ================  ========  ==============
Host bucket              ``hard``          Allowed   Priority
=======================  ================  ========  ==============
ready (or off)           either            yes       ``PrioShare``
not ready                0                 yes       ``PrioExcess``
not ready                1                 no        ``PrioExcess``
=======================  ================  ========  ==============

``svr_hif`` grants one partition per dispatch slot. Among the allowed
partitions with a line operation ready, those at ``PrioShare`` are granted
round robin, and only when none asks is an excess partition granted, by the
same pointer. Each line is reported on ``hif_disp`` once, one cycle after its
first grant. A merge read is reported as its write, and a retry after a NACK
or a region hold is not reported again. The operation carries the priority
of its grant downstream.

A grant takes a token only if it was made at ``PrioShare``. The unit keeps
each partition's priority of the previous cycle, which is the priority the
reported grant was made at. Excess grants are free, so a work-conserving
partition that borrows idle slots keeps its guaranteed minimum.

The ready bit is registered, and the report arrives one cycle after the
grant, so a grant is reflected in ``qos_hif_allow_o`` and ``qos_hif_prio_o``
two cycles after it is made. At most one further in-share grant of the
partition can be made in between, so a host bucket falls at most one token
below zero. A hard partition therefore never takes more than
RATE·T/1,024 + DEPTH + 2 lines in any T cycles (one for the debt, one for
the fraction carried into the window).

5 Configuration Changes
=======================

A change of ``hard`` reaches ``qos_hif_allow_o`` in the next cycle, because
the unit registers the mode. A change of
DEPTH caps the level and sets the ready or full bit in the next cycle. A
change of RATE passes the gain register first and reaches the level one
cycle later. A bucket turned off is ready and full in the next cycle, and a
bucket turned on starts empty. A background bucket that stays on keeps its
level, so a change of rate or depth does not forgive a debt. Every change
therefore takes effect by the second grant after it.

6 Minimum Grant and Issue
=========================

A work-conserving partition that holds host tokens (``PrioShare``) and has a
line operation ready is granted within ``NumPart`` dispatch slots: at most
``NumPart`` - 1 other partitions are granted first. While it asks, no excess
grant is made and the round-robin pointer passes each other in-share
partition at most once. Its report reaches ``svr_qos`` one cycle after the
grant. Slots that ``svr_hif`` cannot use because ``svr_lcmp`` stalls are not
counted.

The descriptor cache's issue stage serves a waiting host operation ahead of
the copy engines. After every host slot one internal operation may take the
next slot, and an engine may take a slot from a waiting host operation only
once in every ``MDC_ISSUE.ENG_EVERY`` slots, so a waiting host operation is
issued within 2 further slots other than replays. Each grant of other
partitions thus costs at most 3 issue slots, and the operation of the
partition above is issued within 3·``NumPart`` issue slots other than
replays (48 at 16 partitions) while it keeps its tokens. Replays of host
operations that waited for a descriptor fetch go first and are not counted.

The engines take the rest. Under a saturated host port the 64 copy reads of
one move pass the issue stage within 64·(2·``ENG_EVERY`` + 2) slots (1,152
at the reset value 8) with both engines busy, and within 64·``ENG_EVERY``
slots (512) with the other engine idle.

7 Verification
==============

The unit testbench (``dv/qos``) drives the regulator with a dispatcher model
that grants in-share partitions round robin first and excess partitions
otherwise. Its two engine sources start moves under the start rule of
section 3 and settle them at their end with a random difference, and its
stack and ring sources charge single lines at random. A reference model of
both buckets, written from sections 2 and 3, is compared with every output
in every cycle. The bound checker ``svr_qos_chk`` holds the host floor, the
caps, the full flag, the grant class rules and, in the unit build, the
minimum-grant bound as concurrent assertions. The following table lists the
tests.

==================  ==========================================================================
Test                Checks
==================  ==========================================================================
``qos_bucket``      random rates, depths and modes changed under random demand
``qos_hard_cap``    hard partition: at most RATE + DEPTH + 1 grants per 1,024 cycles
``qos_borrow``      idle slots go to work-conserving partitions, every minimum kept
``qos_change``      rate, depth and mode changes under traffic
``qos_bg_charge``   each source alone and all four in one cycle, refund capped at DEPTH,
                    debt, an off bucket, saturation at the floor, refill from debt
``qos_bg_settle``   moves and line sources over 40,960 cycles: charged lines within rate,
                    depth and debt, and at least 90% of the rate used
``qos_bg_refund``   moves that end with refunds only, level never below one start per engine
``qos_bg_debt``     DEPTH 64 reads full at level 64, moves of up to 200 lines still start,
                    level never below one move and settlement per engine
``qos_reset``       reset in mid-traffic, a grant and a charge after it
``qos_random``      everything random, two seeds
==================  ==========================================================================

The minimum-grant rule is proved by SymbiYosys (``make formal-qos``) on a
harness of ``svr_qos``, ``svr_hif_grant`` and ``svr_mdc_issue`` at three
partitions. The grant is offered to the issue stage as its host operation,
and the issue stage's host ready is the dispatch slot. Configuration,
demand, background charges, the engines', replays' and internal sources,
``ENG_EVERY`` and the issue stalls are free. Two counters run while a
work-conserving partition holds tokens and asks: one of the dispatch slots
and one of the issue slots other than replays that pass without its grant.
The proof asserts that they stay below ``NumPart`` and 3·``NumPart``, and is
unbounded (``abc pdr``). Each bound less one fails, and so do a planted
fault that freezes the round-robin pointer and one that lets an engine take
any slot. The harness also runs in Verilator at 16 partitions with the
concurrent forms of both properties and ``svr_qos_chk`` bound. In that run
the longest waits reach 15 dispatch slots (the bound) and 34 issue slots
(bound 47).

8 Implementation
================

``make synth-unit UNIT=qos`` maps the unit at full size to 24,389 ASAP7
cells (3,006 µm²) with a worst setup slack of +502.1 ps at the slow corner
against the 2,222 ps clock. The worst path runs from a charge input through
the per-partition sum to its register.
