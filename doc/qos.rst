============================
Svir-IMC Partition Regulator
============================

1 Design
========

``svr_qos`` meters each partition's host dispatch slots and background page
moves with two token buckets per partition. It tells ``svr_hif`` per
partition whether a grant is allowed and at which priority, and tells the
copy engines per partition whether a move may start. The grant itself is
made by the dispatcher in ``svr_hif`` (``svr_hif_grant``), which ranks
in-share partitions ahead of excess ones. Every output is registered or is a
simple function of a register and a configuration bit, so the unit adds no
logic to the dispatcher's grant path.

1.1 Ports
---------

The following table lists the ports. All run on ``clk_i`` with the active-low
asynchronous reset ``rst_ni``.

==========================  ===  ============================================  ==========================================
Port                        Dir  Type                                          Meaning
==========================  ===  ============================================  ==========================================
``csr_qos_part_i``          in   ``svr_part_cfg_t [NumPart-1:0]``              ``hard`` is read: 1 hard reservation,
                                                                               0 work-conserving share
``csr_qos_tok_i``           in   ``svr_part_tok_t [NumPart-1:0]``              host and background rate and depth
``hif_disp_valid_i``        in   ``logic``                                     first grant of a host line, one cycle
                                                                               after the grant
``hif_disp_op_i``           in   ``svr_lop_e``                                 ``LopRead`` or ``LopWrite``; other codes
                                                                               take no token
``hif_disp_part_i``         in   ``logic [PartW-1:0]``                         partition of the grant
``hif_qos_want_i``          in   ``logic [NumPart-1:0]``                       partition has a line operation ready for
                                                                               a grant (read by the bound checker)
``qos_hif_allow_o``         out  ``logic [NumPart-1:0]``                       partition may be granted
``qos_hif_prio_o``          out  ``svr_prio_e [NumPart-1:0]``                  ``PrioShare`` with tokens, else
                                                                               ``PrioExcess``
``eng_qos_start_valid_i``   in   ``logic [NumEng-1:0]``                        engine starts a move this cycle
``eng_qos_start_part_i``    in   ``logic [NumEng-1:0][PartW-1:0]``             owner partition of the move
``qos_eng_bg_ok_o``         out  ``logic [NumPart-1:0]``                       a move of the partition may start
==========================  ===  ============================================  ==========================================

2 Token Buckets
===============

Each bucket holds a signed whole-token level and a 10-bit fraction. In every
cycle the rate is added to the fraction, and the carry out of the fraction
(``frac + rate`` shifted right by 10, at most 64 tokens) is registered and
added to the level in the next cycle. A bucket therefore gains exactly RATE
tokens every 1,024 cycles, spread evenly, and no divider is needed. The level
is capped at DEPTH after the gain, and the charge of the cycle is then
subtracted::

   level' = min(level + gain, DEPTH) - charge
   gain'  = (frac + RATE) >> 10
   frac'  = (frac + RATE) mod 1024

A bucket with RATE and DEPTH both 0 is off. It holds level, fraction and gain
at 0 and is always ready. Reset leaves every bucket off. A bucket whose DEPTH
is 0 and RATE is not never holds a token.

The following table gives the constants of the two buckets.

=====================  ==============  ==================  =====================
Item                   Host bucket     Background bucket   Reason
=====================  ==============  ==================  =====================
Charge                 1 per line      160 per move start  MoveCost
Ready when level is    at least 1      at least 160        one line, one move
Lowest level           -1              -160                see section 3
Ready in reset         yes             no                  bg_ok is a go signal
=====================  ==============  ==================  =====================

The level is 18 bits wide. A charge that would take a bucket below its lowest
level is dropped for the part below it. This happens only when a grant or a
start in flight meets a configuration change, and it bounds the level under
every sequence of inputs.

3 Grant Class and Charging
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

A start is charged in the cycle it is presented, and ``qos_eng_bg_ok_o``
follows one cycle later. An engine starts only in a cycle in which the
partition's ``qos_eng_bg_ok_o`` is high, so only the two engines starting on
one partition in one cycle can take a background bucket below zero, to
-160.

4 Configuration Changes
=======================

A change of ``hard`` reaches ``qos_hif_allow_o`` in the same cycle. A change of
DEPTH caps the level and sets the ready bit in the next cycle. A change of
RATE passes the gain register first and reaches the level one cycle later. A
bucket turned off is ready in the next cycle, and a bucket turned on starts
empty. Every change therefore takes effect by the second grant after it.

5 Minimum Grant
===============

A work-conserving partition that holds host tokens (``PrioShare``) and has a
line operation ready is granted within ``NumPart`` dispatch slots: at most
``NumPart`` - 1 other partitions are granted first. While it asks, no excess
grant is made and the round-robin pointer passes each other in-share
partition at most once. Its report reaches ``svr_qos`` one cycle after the
grant. Slots that ``svr_hif`` cannot use because ``svr_lcmp`` stalls are not
counted.

6 Verification
==============

The unit testbench (``dv/qos``) drives the regulator with a dispatcher model
that grants in-share partitions round robin first and excess partitions
otherwise, and with two engines that start moves on a high
``qos_eng_bg_ok_o``. A reference bucket model written from section 2 is
compared with every output in every cycle. The bound checker
``svr_qos_chk`` holds the level floors and caps, the grant class rules and,
in the unit build, the minimum-grant bound as concurrent assertions. The
following table lists the tests.

=================  ==============================================================
Test               Checks
=================  ==============================================================
``qos_bucket``     random rates, depths and modes changed under random demand
``qos_hard_cap``   hard partition: at most RATE + DEPTH + 1 grants per 1,024 cycles
``qos_borrow``     idle slots go to work-conserving partitions, every minimum kept
``qos_change``     rate, depth and mode changes under traffic
``qos_bg``         starts per partition against the background rate, two engines
``qos_reset``      reset in mid-traffic, a grant and a start after it
``qos_random``     everything random, two seeds
=================  ==============================================================

The minimum-grant rule is proved by SymbiYosys (``formal/qos``) on a harness
of ``svr_qos`` and ``svr_hif_grant`` at three partitions, with free
configuration, demand, dispatch slots and engine starts. The property counts
the slots that pass without a grant while a work-conserving partition holds
tokens and asks, and asserts that the count stays below ``NumPart``. It is
proved unbounded by ``abc pdr``. The same bound minus one fails, and so does
a planted fault that freezes the round-robin pointer. The harness also runs
in Verilator at 16 partitions with ``svr_qos_chk`` bound, where the longest
wait reaches the bound of 15 slots.
