Implementation
==============

We implement mz_dsp with the stock OpenROAD flow scripts on ASAP7. One
configuration (``syn/config.mk``) and one constraint file
(``syn/constraint.sdc``) serve the whole top and each unit, so a unit is
synthesized and timed under the same rules as the design it sits in.

Flow
----

``make synth`` calls ``syn/synth.sh``, which runs the synthesis step of the
flow and then OpenSTA (``syn/sta.tcl``) on the synthesized netlist at the
slow corner. The report contains:

- the worst setup slack, the total negative slack and the number of failing
  setup endpoints
- the worst path of each path group, with its logic depth
- the twenty worst endpoints and the full reports of the worst paths
- the cell count, the area and the flops of each unit

The target fails when synthesis or timing analysis fails or gives no result.
Negative slack is a result and does not fail the target.

To synthesize one unit instead of the top, name its module:

.. code-block:: sh

   make synth UNIT=mz_lsu

The flow keeps its results, logs and reports under the build folder, in
``results/asap7/<unit>/base`` and the matching ``logs`` and ``reports``
folders. The timing report is also kept as ``<unit>.sta.log``.

Synthesis reads ``rtl/mz_dsp.f`` with the slang frontend and defines
``SYNTHESIS`` and ``MZ_ASAP7_MACROS``, so each ``mz_ram_sp`` maps onto the
fakeram macros of the platform. The design is flattened.

Yosys runs without its generic ABC pass (``-noabc``), and the design is
mapped once, by the ABC run of the flow against the liberty files. Both passes
together gave 18 ps more slack and 2% less area in ``make synth
UNIT=mz_dmac``, for nearly five times the run time. The adder map of the
platform is empty, so ABC maps the carry chains.

Libraries and corners
---------------------

======  ======================  ==========================================
Corner  Standard cells          Used for
======  ======================  ==========================================
WC      RVT, SS, 0.63 V, 100 C  setup, and the ``make synth`` report
BC      RVT, FF, 0.77 V, 25 C   hold, in the layout flow
======  ======================  ==========================================

================  ============  ================================
Macro             Organization  Used for
================  ============  ================================
fakeram_256x128   256 x 128     ITCM, I-cache data
fakeram7_2048x39  2048 x 39     DTCM, two per 64-bit bank
fakeram7_256x32   256 x 32      D-cache data, I-cache tags
================  ============  ================================

The macro LEF and liberty files are read from the platform folder of the
flow and are not copied into the repository. The same liberty file of a
macro serves both corners.

Constraints
-----------

==========================  ==================================
Constraint                  Value
==========================  ==================================
clock ``clk`` on ``clk_i``  2777 ps (360 MHz)
input delay, maximum        833.1 ps (30% of the period)
input delay, minimum        50 ps
output delay, maximum       833.1 ps
output delay, minimum       -50 ps
==========================  ==================================

Every input except the clock and every output carries both delays, relative
to ``clk``. The minimum input delay stands for the clock-to-output time of one
flop outside the block, so an input may change 50 ps after the edge at the
earliest. The minimum output delay of -50 ps asks every output to hold its
value for the same 50 ps after the edge, so the hold budget of a port between
two units is checked on the driving side as well as on the receiving side.
The port delays leave 1,110.8 ps for a path that enters and leaves a unit
without passing a flop. Most such paths get more than that in the top, so a
failing in-to-out path of a unit is checked again in the top-level run before
it is called a finding.

ABC maps without the port delays. It trades the speed of a path from or to a
port for area as long as the path looks shorter than the flop-to-flop paths
of the unit, and it often leaves a late input at the far end of a long chain.
Slack on such paths therefore moves by tens of picoseconds for small changes
of structure. We keep 277.7 ps of setup slack (10% of the period) in ``make
synth`` as a margin for placement.

A unit without a clock port (mz_alu, mz_xshift) is timed against a virtual
clock of the same period with no port delays. Its slack is the period minus
the delay of the unit.

Before placement the reset nets have no buffer tree, so the report times data
pins only and leaves recovery and removal checks to the layout flow. In the
runs below the reset nets also reached some data logic, and one cell then
drove thousands of loads. The report therefore gives the driver of each net
with more than 200 loads a delay of 200 ps and an output slew of 50 ps, which
is what a buffer tree of that size costs, and lists those nets. Clock paths
are ideal until clock tree synthesis.

Results
-------

Each row below is one run of ``make synth UNIT=<unit>`` on the commit in its
last column, and the last row is ``make synth`` on the top. Slack is the worst
setup slack at the WC corner over the four path groups (reg2reg, in2reg,
reg2out, in2out), and Failing counts the setup endpoints with negative slack.
The area of mz_tcm and mz_dsp includes 48 macros (32 for the ITCM and 16 for
the DTCM). The mz_dcache row is the cut unit at 8 KB without its MSHRs and
write-back buffer (``PNR_SIZE=reduced``, Reduced runs), and its area includes
8 macros. No run inferred a latch.

Every run of this section but the seventh flat run of the top (Top-level
runs) was timed with the earlier clock of 2780 ps and a minimum output delay
of +50 ps.

===============  =======  ==========  ======  ==========  =======  ============  =======
Unit             Cells    Area (um2)  Flops   Slack (ps)  Failing  reg2reg (ps)  Commit
===============  =======  ==========  ======  ==========  =======  ============  =======
mz_fetch         40,455   5,105.6     5,456   965.6       0        1,699.3       3f82b6a
mz_btb           28,548   3,658.5     4,064   304.7       0        1,881.7       3f82b6a
mz_return_stack  2,205    350.9       489     1,582.7     0        2,376.5       3f82b6a
mz_issue         52,035   6,253.6     5,037   332.8       0        1,367.5       9be6ddc
mz_exu           55,985   6,558.3     1,786   471.4       0        1,040.2       a38e610
mz_alu           2,835    300.2       0       2,004.9     0        none          3f82b6a
mz_dmac          9,072    1,069.1     194     156.1       0        1,470.8       3f82b6a
mz_mul32         8,541    1,001.1     134     738.2       0        2,482.8       3f82b6a
mz_xshift        1,695    168.6       0       2,184.4     0        none          3f82b6a
mz_lsu           38,860   4,893.4     3,657   380.8       0        1,192.2       a38e610
mz_dcache        30,808   6,720.3     3,282   347.4       0        1,453.7       a38e610
mz_tcm           23,874   100,046.5   1,106   445.7       0        1,861.6       3f82b6a
mz_host          19,558   2,635.7     3,190   656.4       0        2,090.5       3f82b6a
mz_core          159,228  19,529.6    13,259  191.1       0        836.6         3f82b6a
mz_dsp           201,362  122,116.3   17,554  130.4       0        772.4         3f82b6a
===============  =======  ==========  ======  ==========  =======  ============  =======

The RTL of commit 3f82b6a predates the MPU, the debug unit and the DMA, and
the flop counts of that commit include the macros (Top-level runs). The
mz_issue row was measured after the split of mz_commit (Commit path of
mz_issue). The mz_exu and mz_lsu rows were run again on commit a38e610 and
gave exactly the figures of the last runs under Accumulate path of mz_dmac
(commit 25d727f) and Address path of mz_lsu (commit 93c3310). Their first
runs, on commit 3f82b6a, gave 274.0 ps for mz_exu and -32.8 ps for mz_lsu.
The reduced mz_dcache run repeats the figures that Reduced runs gives for the
hit store rule, and its worst path runs from ``store_req_i`` to
``store_gnt_o``.

Address path of mz_lsu
~~~~~~~~~~~~~~~~~~~~~~

With the MPU, the EX1 address also drives the 32 region compares of each
slot, which end at the EX2 register. Synthesis buffers each sum bit for that
load with a chain of up to eight buffers (about 480 ps), and the DTCM request
waited for the sum. We made two changes in mz_lsu:

* The DTCM window is tested on the two add operands, one bit of the sum at a
  time from the carry that bit must receive. Only the carry out of the low 17
  bits needs a carry chain, so the request valid no longer waits for the sum.
  The operands are muxed before a single add, and mz_agu now gives the
  selected BASE and INDEX instead of their sum.
* The EX1 offset of a DTCM load is muxed into the request last, after the
  held and drain choices, which are ready early.

Each row below is one run of ``make synth UNIT=mz_lsu``:

==========================  ======  ==========  ==========  =========  ========
Run                         Cells   Area (um2)  Slack (ps)  TNS (ps)   Failing
==========================  ======  ==========  ==========  =========  ========
before                      37,792  4,592.0     -130.1      -268.0     5
window on the operands      37,294  4,539.1     -4.1        -4.1       1
and the offset muxed last   38,023  4,619.2     27.0        0.0        0
==========================  ======  ==========  ==========  =========  ========

Each run has 2,706 flops. Before the changes the worst path ran from
``op_i[1].ag`` to ``dtcm_req_o[1].valid``. After the first change it ran from
the same input to bit 14 of ``dtcm_req_o[1].offset``, through the buffer
chain of sum bit 14. After the second it runs from ``op_i[1].ag`` to bit 30
of ``dc_load_req_o[1].addr``, again through a chain of six buffers on a
loaded sum bit. The worst register-to-register slack is 1,301.1 ps.

We then split mz_lsu into mz_lsu, mz_lsu_ex1 and mz_lsu_port, with all flops
left in place. The flattened split maps differently and failed from
``op_i[1].ag`` to ``dc_load_req_o[1].valid``, which decoded the DRAM window
from bit 31 of the loaded sum. mz_lsu_port now has an address add of its own,
with the held EX2 address and zero muxed onto the operands, and the D-cache
request and the DTCM load offset are taken from it. Each row below is one run
of ``make synth UNIT=mz_lsu``:

=================================  ======  ==========  ==========  ========  =======
Run                                Cells   Area (um2)  Slack (ps)  TNS (ps)  Failing
=================================  ======  ==========  ==========  ========  =======
split                              36,953  4,510.5     -30.9       -30.9     1
port add for the D-cache only      37,552  4,551.9     -35.6       -43.7     2
port add for both ports            37,494  4,571.5     26.7        0.0       0
=================================  ======  ==========  ==========  ========  =======

The last row is the design. Its worst path runs from ``op_i[1].ag`` to bit 12
of ``dtcm_req_o[1].offset`` through a chain of seven buffers on a net of about
90 loads, most of them MPU compare cells, so ABC has merged that bit of the
port add with the EX1 sum. The worst register-to-register slack is
1,333.0 ps. The rows differ by about 60 ps for small changes of structure,
so this slack is not robust.

We then took the MPU compares off the EX1 sum:

* The compares read the EX2 address register. The fault is still decided in
  EX2, in the cause of the slot in ``res_o``.
* With the region set read straight from ``mpu_region_i``, the worst path
  ran from that input through the compares to ``res_o``. mz_lsu therefore
  registers the active set in each cycle (944 flops). The set only switches
  with a commit that flushes EX1, so the copy is current whenever EX2 holds a
  bundle, and an assertion checks this.
* The bank check of the drain choice reads the EX2 addresses, which it uses
  only while EX2 is held. A structural path from the EX1 sum through that
  check to every DTCM request field had set the slack of a run without this
  change.

Each row below is one run of ``make synth UNIT=mz_lsu``:

===================================  ======  ==========  =====  ==========  ========  =======
Run                                  Cells   Area (um2)  Flops  Slack (ps)  TNS (ps)  Failing
===================================  ======  ==========  =====  ==========  ========  =======
before                               37,494  4,571.5     2,706  26.7        0.0       0
MPU check in EX2                     37,219  4,479.5     2,705  36.0        0.0       0
and the set copy and bank check      37,909  4,789.9     3,649  31.5        0.0       0
and an address per AG in mz_agu      39,816  5,037.9     3,649  157.4       0.0       0
ports on the EX1 sum, no AG address  37,016  4,685.8     3,649  149.2       0.0       0
the same, EX2 shift rewritten        39,679  4,983.9     3,649  251.5       0.0       0
window decoded from the sum          38,716  4,905.0     3,649  46.3        0.0       0
the same, EX2 shift rewritten        38,682  4,899.4     3,649  81.4        0.0       0
===================================  ======  ==========  =====  ==========  ========  =======

The worst paths of these runs are:

===================================  =================================================
Run                                  Worst path
===================================  =================================================
before                               ``op_i[1].ag`` to ``dtcm_req_o[1].offset`` bit 12
MPU check in EX2                     ``mpu_region_i`` to the cause of ``res_o[0]``
and the set copy and bank check      ``op_i[1].ag`` to ``dc_load_req_o[1].addr`` bit 31
and an address per AG in mz_agu      ``op_i[1].ag`` to ``dtcm_req_o[1].be``
ports on the EX1 sum, no AG address  ``op_i[0].ag`` to ``dtcm_req_o[0].valid``
the same, EX2 shift rewritten        ``op_i[0].ag`` to ``dc_load_req_o[0].addr`` bit 31
window decoded from the sum          ``op_i[1].ag`` to ``dtcm_req_o[1].valid``
the same, EX2 shift rewritten        ``op_i[0].ag`` to ``dtcm_req_o[0].valid``
===================================  =================================================

The fifth row is the design. The sixth and eighth rows repeat the fifth and
seventh with one logically equivalent change in the EX2 result path (the load
data shift written with a concatenation in place of a product), made in a
scratch copy to see how far the mapping moves. The AG address rows keep the
port add for ``base + K`` and add ``AG.BASE + AG.INDEX`` of each AG in
mz_agu, so that EX1 only picks the address. The design has neither and takes
the port address from the EX1 sum. The window row decodes the DTCM window
from the sum instead of the add operands.

The MPU change gained about 100 ps on the DTCM and D-cache request paths (127
ps and 123 ps in the second run). No variant reached the margin, and a change
away from the path moved the design by 102 ps. Each remaining path below
278 ps starts at the AG number ``op_i[s].ag``. In mz_agu that number selects
BASE, INDEX, STRIDE, LEN and the AGBREV bit (129 bits per slot). In the worst
runs ABC buffers it as a chain of ten or eleven buffers (about 450 ps), with
the request paths at its far end. The worst register-to-register slack of the
design is 1,188.6 ps.

A load that the MPU refuses must not allocate an MSHR, so ``dc_load_use_o``
now also takes the slot's EX2 MPU result (MPU microarchitecture, Data accesses
on the bus). mz_dcache did not change. Each row below is one run of ``make
synth UNIT=mz_lsu``:

==========================  ======  ==========  =====  ==========  ========  =======
Run                         Cells   Area (um2)  Flops  Slack (ps)  TNS (ps)  Failing
==========================  ======  ==========  =====  ==========  ========  =======
before                      37,016  4,685.8     3,649  149.2       0.0       0
MPU result on the lookup    37,958  4,793.6     3,649  191.8       0.0       0
==========================  ======  ==========  =====  ==========  ========  =======

Both worst paths run from ``op_i[135]`` to ``dtcm_req_o[90]``, so the 42 ps
between them is the spread of the mapping. ``dc_load_use_o`` used to arrive
at 377.3 ps, from flops and one gate, and now arrives at 1,285.1 ps, after the
region compares. It still meets its port budget by 660.9 ps. The worst
register-to-register slack is 1,259.9 ps.

The path in the top is longer than either unit shows. In ``make synth
UNIT=mz_dcache`` (92,410 cells, 9,491 flops, -87.4 ps from ``store_req_i`` to
``store_gnt_o``) the logic from ``load_use_i`` takes 1,186 ps to the MSHR line
buffers and 1,040 ps to ``store_gnt_o``, because the store port is offered an
MSHR after both loads. In mz_lsu the logic from ``dc_store_gnt_i`` into the
store buffer takes 634 ps. From the EX2 address register the sum is about
2,471 ps to the line buffers and 2,960 ps through the store grant into the
store buffer, against 2,757 ps before setup. These sums contain no wire
delay. Each unit also maps the region compares as ripple chains of about
1 ns, because ABC sees no budget on them there, so the sums are estimates.

We then shortened the store grant of mz_dcache (D-cache, Timing). With that
change ``make synth UNIT=mz_dcache`` gives 92,563 cells, 9,491 flops and
121.2 ps of setup slack, and the logic from ``load_use_i`` takes 1,046 ps to
the MSHR state and 841 ps to ``store_gnt_o``. The sums become about 2,331 ps
and 2,761 ps, so the path through the store grant is still about 4 ps short
before any wire. If the top misses on it, the lookup can allocate as before,
and the D-cache can drop an MSHR that was allocated by refused loads only, in
the next cycle and before it issues its AR.

To take the AG number off the ``op_i`` paths, mz_lsu now holds a copy of the
AG number of each slot and selects the AG registers with it. mz_core feeds
the copy from the decoded operations of slots 1 and 2 (``de_op``). It is
loaded whenever ``ex2_hold_o`` is low, which is when mz_issue loads its EX1
operation register, so no pipeline cycle changes. With the AG number alone
the worst path started at ``use_ag``, which chooses the add operands, behind
a chain of five buffers. Forming ``AG.BASE + AG.INDEX`` and ``base + K`` in
two adds, with ``use_ag`` choosing the sum, grew the chain to ten buffers, and
we dropped that variant. In the design ``use_ag`` is copied like the AG
number, and ``op_i`` drives neither select. Each row below is one run of
``make synth UNIT=mz_lsu``:

=============================  ======  ==========  =====  ==========  ========  =======
Run                            Cells   Area (um2)  Flops  Slack (ps)  TNS (ps)  Failing
=============================  ======  ==========  =====  ==========  ========  =======
before                         37,958  4,793.6     3,649  191.8       0.0       0
AG number copy                 38,285  4,823.7     3,655  267.2       0.0       0
and two adds chosen by use_ag  38,646  4,884.6     3,655  235.5       0.0       0
AG number and use_ag copies    38,860  4,893.4     3,657  380.8       0.0       0
=============================  ======  ==========  =====  ==========  ========  =======

The worst paths of these runs are:

=============================  ==================================================
Run                            Worst path
=============================  ==================================================
before                         ``op_i[135]`` to ``dtcm_req_o[90]``
AG number copy                 ``op_i[0].use_ag`` to ``dc_load_req_o[0].valid``
and two adds chosen by use_ag  ``op_i[0].use_ag`` to ``dtcm_req_o[0].be`` bit 6
AG number and use_ag copies    ``op_i[1].offset`` bit 0 to ``dc_load_req_o[1].addr``
                               bit 31
=============================  ==================================================

The last row is the design of commit 93c3310, and ``make synth
UNIT=mz_lsu`` on commit a38e610 gave the same figures. Its worst path is the
``base + K`` add itself, and the next paths run from the other offset and
base bits to the D-cache address and the DTCM request valid. The worst
register-to-register slack is 1,192.2 ps, from ``ag_q`` through the index
update into ``spec_index_q``. The assertion ``ag_copy_current`` checks in
simulation that both copies match ``op_i`` for every valid memory operation.

Accumulate path of mz_dmac
~~~~~~~~~~~~~~~~~~~~~~~~~~

mz_dmac met by 156.1 ps on its in-to-out path from ``acc_i`` through the
34-bit accumulate add and the saturation to ``result_o``. In mz_exu, ``acc_i``
came from the EX3 register ``ex3_acc_q``, where the late bypass ends in EX2,
so it did not arrive late in the design. An explicit prefix adder for the EX3
add made no difference, and shifting and clamping the sum in EX2 alone made
the EX3 add a 32-cell chain.

We moved the accumulator register into mz_dmac, which loads ``acc_i`` in each
cycle as mz_exu did. The shift and clamp run in EX2 into a 34-bit addend
register in place of the 49-bit sum, and EX3 keeps only the add and the
saturation. The result latency stays three cycles. Each row below is one run
of ``make synth UNIT=mz_dmac``:

===================================  =====  ==========  =====  ==========  ========  =======
Run                                  Cells  Area (um2)  Flops  Slack (ps)  TNS (ps)  Failing
===================================  =====  ==========  =====  ==========  ========  =======
before                               9,072  1,069.1     194    156.1       0.0       0
prefix add in EX3                    8,898  1,048.8     194    148.8       0.0       0
shift and clamp in EX2               8,571  1,017.9     172    -185.9      -5,334.6  32
and the EX3 accumulator in mz_dmac   8,930  1,055.2     204    593.7       0.0       0
===================================  =====  ==========  =====  ==========  ========  =======

The last row is the design. Before the change the worst path ran from
``acc_i[0]`` to ``result_o[20]`` (21 cells). It now runs from ``x0_i[21]`` to
the partial product register ``x0_high_part_q`` (29 cells), and the EX3 path
from ``acc_q`` to ``result_o`` meets by 691.4 ps. The EX2 path from the
partial products through the sum, shift and clamp into ``addend_q`` meets by
1,315.1 ps.

``make synth UNIT=mz_exu`` gives the rows below for the RTL before and after
the DMAC change:

======  ======  ==========  =====  ==========  ========  =======  ====================
Run     Cells   Area (um2)  Flops  Slack (ps)  TNS (ps)  Failing  DMAC to wb_data_o (ps)
======  ======  ==========  =====  ==========  ========  =======  ====================
before  55,940  6,520.3     1,762  224.9       0.0       0        336.5
after   55,858  6,496.3     1,718  271.1       0.0       0        679.4
======  ======  ==========  =====  ==========  ========  =======  ====================

The last column is the worst register-to-output path of the unit, which
starts in the slot 0 DMAC in both runs (at ``ex3_sh_q`` before and at
``acc_q`` after). The worst path of mz_exu is not in the DMAC. In both runs
it goes from ``ex_op_i`` through the EX1 result logic and the operand bypass
into an EX1 operand register (``branch_b`` before, 36 cells, and
``ex1_operand_q`` after, 35 cells). The change did not touch that logic, so
its 46 ps gain is the spread of the mapping, and it stays below the margin.

We then took the EX1 selects off the operation port. mz_exu holds copies of
the EX1 fields that select data (the ALU function, a one-hot result select,
the shifter fields and ``dmac_three``) and loads them from ``de_op_i`` with
the enable and reset of ``ex_op_q`` in mz_issue. The ALU result path then
starts at a flop and has the whole period. The last word for ``bp_update_o``
adds the bundle length to PC bits 3:2 only. Its upper bits are those of the
PC or, on a carry, of ``ex1_info_i.fallthrough``, which is already the PC
plus the length. Each row below is one run of ``make synth UNIT=mz_exu``, and
the first repeats the last row above:

=========================  ======  ==========  =====  ==========  =============================
Run                        Cells   Area (um2)  Flops  Slack (ps)  Worst path
=========================  ======  ==========  =====  ==========  =============================
before                     55,858  6,496.3     1,718  271.1       ``ex_op_i`` (``alu_fn``) to
                                                                  ``ex1_operand_q``, 35 cells
ALU and shifter copies     56,404  6,579.0     1,784  330.4       ``ex_op_i`` (``dmac_three``)
                                                                  to ``x0_high_part_q`` of
                                                                  the slot 1 DMAC, 38 cells
and ``dmac_three``         55,985  6,558.3     1,786  471.4       ``acc_q`` of the slot 1
                                                                  DMAC to ``wb_data_o``, 32
                                                                  cells
=========================  ======  ==========  =====  ==========  =============================

The last row is commit 25d727f. No run has a failing endpoint. The last-word
path was the worst in2out path of the first run with 289.1 ps and is not the
worst of the last one. The worst path of each group in the last run is:

=======  ==========  =====================================================
Group    Slack (ps)  Path
=======  ==========  =====================================================
reg2reg  1,040.2     copied ALU function through mz_alu and the bypass
                     into ``ex1_operand_q``, 36 cells
in2reg   550.9       ``ex_op_i`` (``mul_fn``) to a partial-product
                     register of the slot 0 multiplier, 33 cells
reg2out  471.4       ``acc_q`` of the slot 1 DMAC through the EX3 add to
                     ``wb_data_o``, 32 cells
in2out   578.3       ``ex_op_i`` to ``ex1_redirect_o``, 13 cells
=======  ==========  =====================================================

The DMAC was not changed, so the drop of its register-to-output slack from
679.4 ps to 471.4 ps is again the spread of the mapping. ``make synth
UNIT=mz_exu`` on commit a38e610 gave the cells, area, flops and group slacks
of the last run exactly.

Other units
~~~~~~~~~~~

``make synth UNIT=mz_debug`` gives 5,916 cells, 764.0 um2, 801 flops and
618.6 ps of setup slack, from PADDR to PRDATA, with 2,123.3 ps of
register-to-register slack. Its internal reset flop drives 798 flop resets.

The fetch row of the Results table predates the loop buffers. With the loop
buffers, loop restore and invalidate, ``make synth UNIT=mz_fetch`` gave
-55.8 ps of setup slack and 409 failing endpoints (7,124 ps in total). The
failing paths ran from ``itcm_rsp_i`` through the predecode of a loop set-up
and its self mark in F2 into the queue entries, the return stack and the loop
counts. We shortened them in two ways, neither of which adds a cycle to any
fetch path:

- The F2 checks reach the return stack only through a few registers. F1
  moves the speculative pointer before the checks are known, the next cycle
  reads the pointer through a registered correction, and a push is written
  one cycle late (Fetch microarchitecture, Return stack).
- F2 decides the self mark of a set-up for all words in parallel from the
  low length bits and picks the set-up word afterwards, so the 13-bit length
  add and its compares left the path.

With both changes, ``make synth UNIT=mz_fetch`` gave 85,847 cells,
10,058.6 um2, 6,610 flops and 36.6 ps of setup slack with no failing
endpoint. A later run gave 86,558 cells, 10,118.9 um2, 6,678 flops and
98.6 ps of setup slack. By then the loop checkpoint had gained its known bit,
the queue, aligner and bundle PC had moved into mz_fetch_al, and a register
count was offered again after a dropped block. The worst path of that run
stays inside mz_loop_predict, from the last-word register of loop 0 to that
of loop 1 (57 cells).

``make synth UNIT=mz_dma`` gave 68,111 cells, 8,415.4 um2 and 7,767 flops,
with 747.2 ps of setup slack on the in-to-out path from ``creg_req_i`` to
``creg_rsp_o`` and 1,555.2 ps from register to register. The burst buffer
mz_dma_buf has 4,929 of the flops (table below). 4,096 of them are its data
array ``data_q`` (4 slots of 8 beats of 128 bits), and the rest are its slot
table, tags and AXI state.
The DMA note (Channel count) gives a later run of the same target with
69,471 cells, 7,767 flops and 717.5 ps.

The caches and the interrupt controller were each synthesized alone with
``make synth UNIT=<unit>`` while they were built:

============  ==========  ============================================
Unit          Slack (ps)  Note
============  ==========  ============================================
mz_icache     516.2       no latch, after the AR hold repair and the
                          fill split (584.6 before)
mz_axi_arb    271.7       after the AR hold and read-before-write
                          repairs
mz_dcache     121.2       1,084 ps register to register, 9,491 flops,
                          after the store grant change (-87.4 before)
mz_irq        2,081       register to register
============  ==========  ============================================

With the MPU terms, ``make synth UNIT=mz_icache`` gives 618.9 ps (Cache
microarchitecture, Timing).

Top-level runs
~~~~~~~~~~~~~~

A ``make synth`` of the top on the design with the trace register and the
loop back-edge work, before the caches, DMA, interrupt controller, MPU and
debug unit, gave 226,006 cells, 125,144.8 um2 and 205.4 ps of worst setup
slack at the WC corner, on a path inside mz_loop_predict. A first run with
the MPU, the debug unit and the DMA was stopped after 48 minutes in the ABC
mapping step on a shared machine and gave no figures.

With all units in, a flat ``make synth`` of the top then finished. It ran on
the RTL before the splits of mz_fetch, mz_lsu and mz_icache, the I-cache AR hold
and arbiter repairs and the interrupt source and RETI changes, which came in
while it ran. ABC took 2 hours 10 minutes of the 2 hours 24 minutes of
synthesis on this machine while other jobs ran, and the timing script took
about 70 minutes more.

=====================  ==================================================
Item                   Result
=====================  ==================================================
cells                  471,744 with 76 macros, 173,200.5 um2
flops                  44,300
worst setup slack      35.8 ps at WC, no failing endpoint, from the
                       last-word register of loop 0 in mz_loop_predict
                       back to that register (55 cells deep)
worst hold slack       31.1 ps, no failing endpoint
other groups           in to register 418.5 ps, register to out 1,362.7 ps,
                       in to out 516.3 ps
latches                none
=====================  ==================================================

A second flat ``make synth`` of the top ran on commit f6f6a43. It contains
the loop state, LSU, DMAC and D-cache MSHR changes of this note and predates
the MPU bus rule (design review, R-15 and R-16), the D-cache store grant
change and the DMA channel count from the struct. It took 3 hours 27 minutes
on one core beside other work:

=====================  ==================================================
Item                   Result
=====================  ==================================================
cells                  479,309 with 76 macros, 174,267.6 um2
flops                  45,332
worst setup slack      314.6 ps at WC, no failing endpoint, from
                       ``dma_rsp_i`` through the beat count of a DMA channel
                       into its ``bytes_o`` register (33 cells deep)
worst hold slack       31.1 ps, no failing endpoint
other groups           register to register 489.4 ps (issue bundle
                       register to a debug counter, 42 cells), register
                       to out 1,204.7 ps, in to out 574.9 ps
latches                none
=====================  ==================================================

The loop state path that set the slack of the first run no longer limits the
top. The report does not split the flops by unit, and the five nets above 200
loads are the reset nets and the internal debug reset, as before.

Since the second run, ``make synth`` also prints the flops of each unit in
the ``FLOPS`` section of the timing report. ``syn/sta.tcl`` counts them in
OpenSTA on the flat netlist:

- ``all_registers`` gives the edge-triggered registers and the latches. The
  SRAM macros, which OpenSTA lists among the edge-triggered registers, get a
  column of their own.
- A register belongs to the instance path in its name. Module instances are
  named ``u_*``, and a generate scope (``g_channel[0]``) stays in the path
  without counting as a level.
- There is a row for every instance down to two levels below the top, and
  the last level includes everything under it. A register outside every
  instance belongs to the top, and a unit without sub-instances gets a single
  row.

The timing script stops with an error, which fails ``make synth``, when:

- no register is found
- a register has a name generated by Yosys (``_<n>_``), which keeps no
  hierarchy
- the rows do not add up to the register count of ``all_registers``

The flop figures of earlier runs in this note include the macros of a unit,
and the figures of the two top runs above include their 76 macros. The
mz_tcm row of the Results table (1,106, commit 3f82b6a) is 1,058 flops and
48 macros. When the count changed (commit a93d7a1), ``make synth
UNIT=mz_tcm`` counted 1,110 with the macros and 1,062 flops and 48 macros
without them.

The count replaced ``syn/flops_per_unit.py``, a script that read the netlist
and the Liberty files itself. Both gave the same rows on the netlists of
``make synth UNIT=mz_irq`` and ``make synth UNIT=mz_dma`` (no latch or macro
in either):

=================================  ===========  =====  =======
Unit                               Module       Flops  Subtree
=================================  ===========  =====  =======
mz_irq                             mz_irq       588    719
``u_arb``                          mz_irq_arb   131    131
mz_dma                             mz_dma       6      7,767
``g_channel[0..7].u_chan`` (each)  mz_dma_chan  354    354
``u_buf``                          mz_dma_buf   4,929  4,929
=================================  ===========  =====  =======

A third flat ``make synth`` of the top ran on commit 8e01a0d, with the MPU bus
rule (R-15, R-16), the D-cache store grant change and the DMA channel count
from the struct. Synthesis took 2 hours 45 minutes on one core and the
timing script 54 minutes, beside layout runs:

=====================  ==================================================
Item                   Result
=====================  ==================================================
cells                  479,970 with 76 macros, 174,435.4 um2
flops                  45,257 (the timing script of that commit printed
                       45,333, with the macros)
worst setup slack      351.2 ps at WC, no failing endpoint, from
                       ``dma_rsp_i`` through the beat count of a DMA
                       channel into its ``bytes_o`` register (33 cells)
worst hold slack       31.1 ps, no failing endpoint
other groups           register to register 559.8 ps (the F2 loop buffer
                       flag of mz_fetch_f2 into ``short_o`` of
                       mz_loop_predict, 45 cells), register to out
                       1,455.2 ps, in to out 594.7 ps
latches                none
=====================  ==================================================

The twenty worst endpoints are all ``bytes_o`` bits of the DMA channels, from
351.2 to 458.6 ps. The path that the MPU bus rule added, from the EX2 address
through the MPU compares, ``dc_load_use_o``, the MSHR allocation and
``store_gnt_o`` into the store buffer, runs from register to register, so it
meets by at least 559.8 ps in the top. The sum of 2,761 ps that the unit
netlists gave for it (Known issues) came from the port budgets of the two
units.

A fourth flat ``make synth`` of the top ran on commit 8594ca6, with the EX1
select copies of mz_exu and mz_lsu, the loop plan of mz_commit formed in EX1,
the D-cache store grant from registered MSHR state and the landed set-up
register of mz_loop_predict. Synthesis took 2 hours 23 minutes on one core
and the timing script 24 minutes, beside layout runs:

=====================  ==================================================
Item                   Result
=====================  ==================================================
cells                  494,413 with 76 macros, 175,590.6 um2
flops                  45,458
worst setup slack      289.0 ps at WC, no failing endpoint, from
                       ``dma_rsp_i[143]`` through the beat count of DMA
                       channel 4 into its ``bytes_o`` register (36 cells)
worst hold slack       31.1 ps, no failing endpoint
other groups           register to register 683.0 ps (the decoded bundle
                       register of mz_issue to the F1 address register of
                       mz_fetch, 40 cells), register to out 1,479.6 ps, in
                       to out 600.1 ps
latches                none
=====================  ==================================================

The twenty worst endpoints are again ``bytes_o`` bits of the DMA channels,
from 289.0 to 474.8 ps. The five nets above 200 loads are ``core_rst_n``,
``sys_rst_n``, the internal debug reset and two nets that the netlist does
not name (21,046 and 318 loads).

The flops of each unit below came from the FLOPS table of ``syn/sta.tcl``,
run on the netlist of this run. ``syn/flops_per_unit.py``, which the synthesis of
that commit still ran and which has since been removed, gave the same
figures.

===================  ==========================  ======
Instance             Module                      Flops
===================  ==========================  ======
u_core.u_fetch       mz_fetch                    6,834
u_core.u_issue       mz_issue                    3,605
u_core.u_exu         mz_exu                      1,726
u_core.u_lsu         mz_lsu                      3,651
u_dcache             mz_dcache                   9,477
u_icache             mz_icache                   2,303
u_dma                mz_dma                      7,747
u_host               mz_host                     3,585
u_mpu                mz_mpu                      2,079
u_tcm                mz_tcm                      1,060
u_debug              mz_debug                    837
u_irq                mz_irq                      715
u_cache_arb          mz_axi_arb                  305
u_sys_arb            mz_sys_arb                  20
u_sys_reset_sync     mz_reset_sync               2
u_dbg_reset_sync     mz_reset_sync               2
top                  mz_dsp (``trace_o``         1,510
                     register)
total                                            45,458
===================  ==========================  ======

Of the D-cache flops, 2,482 sit in the MSHRs, 1,089 in the write-back buffer
and 154 in its registers. Of the DMA flops, mz_dma_buf has 4,909 and each
channel 354.

Since this run, mz_commit and mz_loop_predict have been split into
sub-modules, and signals have been renamed. The splits were proved equal to
the modules before them (Commit path of mz_issue and Loop state path of
mz_fetch). The D-cache has also gained the hit store rule (design review,
R-18), which adds two flags, a column register and one term of each load
grant.

A fifth flat ``make synth`` of the top ran on commit a96dc4d, with the
splits of mz_commit and mz_loop_predict and the hit store rule. Synthesis took
2 hours 39 minutes on one shared core and the timing script 34 minutes,
beside the layout runs of mz_exu, mz_dma and mz_issue:

=====================  ==================================================
Item                   Result
=====================  ==================================================
cells                  486,843 with 76 macros, 175,081.6 um2
flops                  45,464
worst setup slack      372.2 ps at WC, no failing endpoint, from
                       ``dma_rsp_i[143]`` into the ``bytes_o`` register
                       of DMA channel 2 (32 cells)
worst hold slack       31.1 ps, no failing endpoint
other groups           register to register 610.8 ps (the decoded bundle
                       register of mz_issue to a performance counter of
                       mz_debug, 42 cells), register to out 1,449.8 ps,
                       in to out 630.2 ps
latches                none
=====================  ==================================================

The twenty worst endpoints are again ``bytes_o`` bits of the DMA channels and
three bits of the memory address register of mz_debug, from 372.2 to
530.1 ps. The flops per unit are those of the fourth run, except that the
D-cache has 9,483, six more, which the flags and the column register of the
hit store rule add. Since this run, signals of several
units have been renamed (the token streams are otherwise equal), and the BTB
lookup of mz_fetch compares every entry with the lookup tag (mz_fetch,
below), which a Yosys equivalence check proved equal to the lookup before it.

A sixth flat ``make synth`` of the top ran on commit 4e9eb47, after the BTB
lookup was restructured. It gave 484,472 cells, 175,099.3 um2, 45,464 flops,
76 macros and no latch, with 326.4 ps of setup slack at WC (``dma_rsp_i[143]``
into ``bytes_o`` of DMA channel 2, 36 cells deep), 591.6 ps from register to
register, 519.5 ps from input to output, 1,339.0 ps from register to output
and 31.1 ps of hold slack. Synthesis and the timing script took 4 hours 7
minutes beside layout runs and simulations.

A seventh flat ``make synth`` of the top ran on commit ae52184, with the
constraints of this note (2777 ps, minimum output delay -50 ps), the repairs
of mz_debug, mz_commit_debug, mz_dma_chan and mz_icache_fill, the descriptor
check of mz_dma_chan and the replay store wait of mz_lsu. The RTL of the
current commit differs from ae52184 in comments only. Synthesis took 2 hours
3 minutes and the timing script 35 minutes, beside layout runs and
simulations:

=====================  ==================================================
Item                   Result
=====================  ==================================================
cells                  501,852 with 76 macros, 177,126.6 um2
flops                  45,708
worst setup slack      374.4 ps at WC, no failing endpoint, from
                       ``dma_rsp_i[142]`` into the ``bytes_o`` register
                       of DMA channel 3 (34 cells)
worst hold slack       15.8 ps, no failing endpoint
other groups           register to register 522.6 ps (``f1_addr_q`` of
                       mz_fetch to the landed loop state of
                       mz_loop_predict, 43 cells), register to out
                       1,446.9 ps, in to out 611.1 ps
latches                none
=====================  ==================================================

The twenty worst endpoints are ``bytes_o`` bits of the DMA channels and three
bits of the memory address register of mz_debug, from 374.4 to 508.9 ps.
Against the sixth run the top has 244 flops more: 30 in each DMA channel
(the registered span of the descriptor check and the held host abort), three
in mz_debug and the ``store_left_q`` flop of mz_lsu.

A hierarchical run on the RTL of the second flat run (commit f6f6a43)
finished in 52 minutes. It is ``make synth`` with
``SYNTH_HIERARCHICAL=1 SYNTH_MINIMUM_KEEP_SIZE=2000`` in the environment,
which the ORFS synthesis script reads. Each module above about 2,000 gate
equivalents is kept and mapped alone, so no logic is optimized across those
boundaries. The run gave 529,899 cells and -776.5 ps with 2,008 failing
endpoints. Its worst path stays inside mz_fetch. It leaves mz_loop_predict
for the loop buffer compare in mz_loop_buffer, the fetch address select and
the BTB lookup in mz_btb, and comes back to the loop registers across four
kept modules. The flat run maps that logic as one and meets, so a
hierarchical flow for layout must flatten mz_fetch.

Loop state path of mz_fetch
~~~~~~~~~~~~~~~~~~~~~~~~~~~

The worst path of the flat top run and of ``make synth UNIT=mz_fetch`` ran
from the last-word register of loop 0 to that of loop 1. It chose the loop
buffer in F1 through 30-bit subtractions of the loop start and last word and
their compares, fanned that choice out to the word mux of the buffers,
predecoded the chosen words for a LOOP and added the F1 address, the word
index and the body length into the new last word. Placement had lengthened
the worst fetch path of an earlier layout considerably (Findings), so we
shortened the path in the RTL without adding a cycle to any fetch path:

- Each loop copy keeps a flag for a body of at most eight words and the body
  length beside its start and last word. A set-up word gives the length
  directly, and a commit restore forms it from LSn and LEn.
- The buffer choice compares the F1 address with the loop start, the F2 block
  and the fill stage by block and takes word positions from the low bits. The
  back-edge lookup compares the last word of each loop by block as well.
- Both buffers are read at their own position. A group does not set up the
  loop whose buffer it comes from, so loop n is predecoded from the other
  buffer only, and the buffer choice no longer steers the word mux.
- The start and last word of a set-up are formed for each word of the group
  in parallel with the predecode, in F1 and in F2, and the set-up word then
  selects one of them. F2 also forms the count after a first back edge for
  every word.
- F2 predecodes its words before a faulting word is replaced by the fault
  NOP, and the fault reaches only the E bits that the self mark reads.

Each row below is one run of ``make synth UNIT=mz_fetch``, with the changes
added in this order:

===========================  ======  ==========  =====  ==========  ========  =======  ===============================
Run                          Cells   Area (um2)  Flops  Slack (ps)  TNS (ps)  Failing  Worst path
===========================  ======  ==========  =====  ==========  ========  =======  ===============================
before                       86,558  10,118.9    6,678  98.6        0.0       0        last word of loop 0 to last
                                                                                       word of loop 1, 57 cells
compares by block, both      83,803  9,892.0     6,686  337.4       0.0       0        ``itcm_rsp_i`` to the count of
buffers read, parallel adds                                                            loop 0, 34 cells
count per word               83,272  9,838.3     6,686  247.9       0.0       0        ``itcm_rsp_i`` to the count of
                                                                                       loop 0, 37 cells
predecode before the fault   83,641  9,864.6     6,686  521.0       0.0       0        ``itcm_rsp_i`` to a queue
                                                                                       entry, 35 cells
Verible formatting           83,855  9,907.4     6,686  484.2       0.0       0        ``itcm_rsp_i`` to the count of
                                                                                       loop 1, 31 cells
I-cache MPU output           83,638  9,873.4     6,686  413.6       0.0       0        ``itcm_rsp_i`` to the loop
                                                                                       count, 35 cells
===========================  ======  ==========  =====  ==========  ========  =======  ===============================

Before these changes the worst path from ``itcm_rsp_i`` met by 166.6 ps and
ended at the last word of loop 0.

The last row was the design until the landed register below. It adds the F2
MPU fault as an output for the I-cache and lets F2 take a refused I-cache
block without an answer. Its worst path starts at the ``live`` bit of the
ITCM response, and the paths that start at the F2 MPU flop meet by
1,210.5 ps. We have not found which part of that change cost its 70.6 ps.

The Verible row differs from the one before it only in source formatting and
in two rewrites of the same logic. Its worst register-to-register path runs
from the F2 address to the last word of loop 0 and meets by 864.5 ps (36
cells). The third row lost 89.5 ps against the
second for a change that only removes a decrement, and the Verible row lost
36.8 ps for none, which shows how far ABC moves these paths for a small
change of structure.

A reduced run of the unit on commit 41b5404 still ended its worst path in the
loop state, from ``itcm_rsp_i`` through the F2 predecode, the self mark and
the next-state mux into the start of loop 1. We took the set-up and the late
F2 checks out of that mux without moving a fetch cycle:

- A set-up found in F2 or in the F1 predecode is written into a landed
  register of its loop (``landed_q`` and ``landed_state_q``). In the next
  cycle every reader of the loop state sees the landed values through a 2:1
  mux, and the state flops take them at the end of that cycle. The state flops
  of that loop are don't care for the one cycle.
- The count, known and valid bits are formed with and without a self mark,
  and the self mark selects between them last. F1 never advances under a self
  mark.
- The land check of F2 (``rsp.valid`` and the E check of the mark) gates the
  predecode at its end, and the self mark of a stale block is formed without
  the compare of the stale word with the chosen set-up.
- The last word and the count after a first back edge take response bits, so
  they are written as a prefix adder and a zero test. ABC mapped the plain
  add as a ripple chain over 30 bits.
- The F2 read of a loop buffer takes its address from the F2 register, which
  holds the loop start plus the slot (assertion ``buffer_read_at_f2``). The
  fill stage and the block register load on every F2 block, and only their
  valid bits wait for the landing. The queue writes the whole block and moves
  its tail by the pushed words only, because the words behind a self mark fall
  into free entries.
- F2 reads each response bit from its own port under the port decode.

Each row below is one run of ``make synth UNIT=mz_fetch PNR_SIZE=reduced``.
The loop state column is the worst path into any flop of mz_loop_predict
(``MZ_TO='u_loop_predict.*'``).

============================  ======  =====  ==========  ==========  ==========  ================================
Run                           Cells   Flops  Slack (ps)  Loop state  reg2reg     Worst path
                                                         (ps)        (ps)
============================  ======  =====  ==========  ==========  ==========  ================================
before (41b5404)              47,494  3,154  453.9       453.9       839.1       ``itcm_rsp_i`` to the start of
                                                                                 loop 1, 30 cells
landed register (0faa123)     45,619  3,308  510.8       550.0       970.8       ``itcm_rsp_i`` to the queue
                                                                                 count, 31 cells
late F2 checks (ef729e1)      46,765  3,308  511.4       604.2       928.6       ``itcm_rsp_i`` to the queue
                                                                                 count, 32 cells
============================  ======  =====  ==========  ==========  ==========  ================================

The paths into the loop state rose by 150.3 ps, and the start and last-word
flops no longer appear among the 20 worst endpoints. The worst endpoints of
the last row are the queue count (511.4 ps) and tail (536.6 ps), the present
bits of the loop buffers (572.5 ps), the register count flag ``applied_q``
(604.2 ps), the loop checkpoint in F2 (616.2 ps) and the count of a loop
(624.8 ps). All of them depend on the self mark. The paths to the queue
count, the present bits and the loop count share their first 16 cells from
the response (766 ps) and then spend 520 to 640 ps in their own logic and
buffers. The second row gained 57 ps overall for a change that shortened the
loop state paths by more, and the third moved the worst endpoint by 0.6 ps,
because ABC maps these paths for area wherever they look short. The runs
therefore still lack the wide margin we aimed for. A further step must take
the self mark itself off the response path, and we have not tried one.

``make test-fetch`` printed the same result lines before and after the
change, cycle counts and loop figures included. The lockstep runs below gave
the same figures as on commit 41b5404:

- loop_restore, loop_cost and loop_counts
- branch_cost, branch_cost_dram, call_return and straight
- fir64, irq_latency and overlay_playback
- random and random_mixed, seeds 1 and 2 of each

The reduced layout has not been run on this RTL.

Later the F2 predecode, the stale check and the self mark moved out of
mz_loop_predict into mz_loop_predecode (commit 9baf944), and the loop state,
its landed register and its next state became one packed struct per loop
(commit 717b00a). Each step was checked with a Yosys script of
``equiv_make``, ``equiv_simple -seq 2`` and ``equiv_induct -seq 2``, written
like the proof script that ``dv/mutants/equiv_mutant.py`` then ran but not
kept in the repository, with
mz_loop_predict of the commit before as gold and the flattened new version as
gate. It proved all 1,916 matched signals of the split and all 3,441 of the
struct, every output and flop among them. For the struct the script added a
wire to the gate for each old flop name, matched to its field of ``state_q``
or ``landed_state_q``.

The rows below are runs of ``make synth UNIT=mz_fetch PNR_SIZE=reduced``, and
the first repeats the figures of the last row above:

====================  ======  ==========  =====  ==========  ==========  ==========  ================================
Run                   Cells   Area (um2)  Flops  Slack (ps)  Loop state  reg2reg     Worst path
                                                             (ps)        (ps)
====================  ======  ==========  =====  ==========  ==========  ==========  ================================
before (8594ca6)      46,765  5,497.8     3,308  511.4       604.2       928.6       ``itcm_rsp_i`` to the queue
                                                                                     count, 32 cells
split (9baf944)       46,604  5,498.1     3,308  539.6       539.6       836.7       ``redirect_i`` to the short bit
                                                                                     of loop 1, 30 cells
struct (717b00a)      46,624  5,549.9     3,308  571.7       571.7       884.8       ``loop_count_i`` to the count
                                                                                     of loop 1, 30 cells
====================  ======  ==========  =====  ==========  ==========  ==========  ================================

The logic is the same in all three runs, so the differences come from how ABC
mapped it. The worst endpoint moved to a different path in each run. The
worst slack rose by 28.2 ps and then 32.1 ps, and the paths into the loop
state lost 64.6 ps and then regained 32.1 ps, moves of the size of the
Verible row above.

The full unit shows the same. ``make synth UNIT=mz_fetch`` gave 83,384 cells,
9,891.9 um2, 6,840 flops and 567.5 ps on commit 8594ca6, and 83,594 cells,
9,912.7 um2, 6,840 flops and 620.2 ps with the struct. In both runs the worst
path runs from ``loop_count_i`` to the count of a loop (30 cells).

A hierarchical run of mz_fetch alone (``make synth UNIT=mz_fetch`` with the
two variables of the hierarchical top run) shows the same path shortened
across the kept modules. The run after the change used the RTL of the fourth
row of the first table of this section, which had the same logic as the
design before the I-cache MPU output:

======  ==========  ============  =======  ===========================================
RTL     Slack (ps)  TNS (ps)      Failing  Worst path
======  ==========  ============  =======  ===========================================
before  -985.2      -548,351.8    1,005    last word of loop 0 through mz_loop_buffer,
                                           the fetch address select and mz_btb back
                                           into mz_loop_predict, 76 cells
after   -179.8      -83,912.2     766      start of loop 1 through the F2 read of
                                           mz_loop_buffer and mz_fetch_f2 into the F2
                                           predecode and the last word of loop 1, 60
                                           cells
======  ==========  ============  =======  ===========================================

The worst path no longer passes the BTB lookup. The F2 read of a buffer
still forms the word address from the loop start and then compares it with
the fill stage in full, which the flat run maps well and the hierarchical run
does not. A hierarchical flow must therefore still flatten mz_fetch.

Commit path of mz_issue
~~~~~~~~~~~~~~~~~~~~~~~

The first run of ``make synth UNIT=mz_issue`` (commit 3f82b6a) met by
254.8 ps, but on commit 41b5404, before this change, the unit met by 54.4 ps
only. Its worst paths ran from the slot causes in ``mem_res_i`` and from
``ex2_ctrl_data_i`` into the compare of the next PC with the address fetch
went on to, and on through the flush decision to ``redirect_o``. The report
shows that compare mapped as a chain of six OR gates with the late operands
at its far end.

We changed the commit in three steps:

- The loop work of mz_commit, now held in mz_commit_loop, moved one cycle
  earlier. While a bundle is in EX1, mz_commit_loop forms its loop-end step,
  its next PC without a transfer, the end address of a LOOP and the compare
  of both PCs with the fetch address, against the loop registers the bundle
  will meet in EX2. These are registered with the EX2 stage, and the fetch
  form of each loop count and of the count after a step is kept in flops
  beside the count. In EX2 the branch outcome, the register count of a LOOP
  and the causes only select among them. Two assertions check the registered
  values against a direct computation in every simulation
  (``loop_plan_current``, ``fetch_count_current``).
- The commit decision became a flat test of all causes, and the late set-up
  and step are applied to the next loop registers last.
- The flush is written without the fire term, because an interrupt entry and
  a breakpoint stop flush on their own. An assertion (``flush_by_event``)
  checks it against the original form.

Each row below is one run of ``make synth UNIT=mz_issue``:

=======================  ======  ==========  =====  ==========  =======  ===================================
Run                      Cells   Area (um2)  Flops  Slack (ps)  Failing  Worst path
=======================  ======  ==========  =====  ==========  =======  ===================================
before                   50,288  6,096.5     4,956  54.4        0        ``mem_res_i`` (slot 1 cause) to
                                                                         ``redirect_o.pc``, 23 cells
loop plan                50,958  6,199.8     5,037  225.3       0        ``mem_res_i`` (slot 1 cause) to
                                                                         ``redirect_o.loop.start[1]``, 19
                                                                         cells
flat commit              52,415  6,278.6     5,037  215.4       0        breakpoint address in ``dbg_i`` to
                                                                         ``redirect_o.loop.start[1]``, 21
                                                                         cells
flush without fire       51,553  6,221.2     5,037  225.9       0        ``mem_res_i`` (slot 1 cause) to
                                                                         ``redirect_o.loop.start[0]``, 19
                                                                         cells
=======================  ======  ==========  =====  ==========  =======  ===================================

The last row is the design (commit 8e8c17c). Its worst path runs from the
slot 1 cause through the commit decision and the set-up select of the next
loop start, which is buffered as a tree of three levels, into the redirect
field. Eight endpoints of ``redirect_o.loop.start[0]`` are below 278 ps, and
the unit is still short of the margin (Known issues). The second change lost
9.9 ps against the first, which is within what ABC moves for a change of
structure.

We then split mz_commit into mz_commit, mz_commit_loop and mz_commit_debug
(Core pipeline, Commit) in commit 9be6ddc. The logic did not change. An eqy
run with mz_commit as the top, the mz_commit.sv before the split as gold and
the three new files as gate, both flattened, with the sat strategy at depth 5,
proved all 1,572 partitions equal. Its configuration is not in the
repository. The mapping did change. A run of the design before the split
with one register renamed gave the figures of the last row exactly, so the
runs repeat and the difference comes from the netlist that ABC is given.

On top of the split we tried three restructures in which the commit decision
selected the loop state for fetch last, from its values with and without a
commit. In the last of them each field had a select of its own, formed from
the commit decision and an early term of the EX2 bundle. All three mapped
worse, because ABC drove the larger load of the commit decision through a
chain of five to seven buffers:

=======================  ======  ==========  =====  ==========  =======  ===================================
Run                      Cells   Area (um2)  Flops  Slack (ps)  Failing  Worst path
=======================  ======  ==========  =====  ==========  =======  ===================================
split of mz_commit       52,035  6,253.6     5,037  332.8       0        ``dbg_i.reg_valid`` to
                                                                         ``dbg_o.reg_rdata[31]``, 18 cells
start and end last       53,437  6,370.4     5,037  236.3       0        breakpoint address in ``dbg_i`` to
                                                                         ``redirect_o.loop.count[0]``, 19
                                                                         cells
counts last as well      53,115  6,376.0     5,037  259.5       0        ``mem_res_i`` (slot 2 cause) to
                                                                         ``redirect_o.loop.count[1]``, 17
                                                                         cells
a select per field       53,689  6,407.1     5,037  155.9       0        ``irq_pending_i`` to
                                                                         ``redirect_o.loop.end_addr[1]``, 21
                                                                         cells
=======================  ======  ==========  =====  ==========  =======  ===================================

The first row is the design (commit 9be6ddc), and we kept none of the
restructures. The path from the slot 1 cause through the set-up select to
``redirect_o.loop.start[0]`` has 334.2 ps there, against 225.9 ps before the
split, so the unit now meets the margin. That path has the same logic as
before, and the margin rests on the mapping (Known issues).

Critical paths
--------------

The worst path of each unit, with the delay spent inside the unit (arrival
minus the input delay where the path starts at a port) and the number of
cells between launch and capture:

===============  =======  =====  ============================================
Unit             Inside   Cells  Path
===============  =======  =====  ============================================
mz_fetch         961 ps   23     ``bp_update_i`` (BTB training from EX1) to
                                 a BTB entry flop
mz_btb           807 ps   18     ``lookup_word_addr_i`` to ``target_o``, set
                                 index, tag compare of both ways and way
                                 select
mz_return_stack  363 ps   7      stack pointer to ``top_o``
mz_issue         779 ps   18     ``dbg_i.reg_valid`` to
                                 ``dbg_o.reg_rdata``, the debugger read
                                 through the control register select and
                                 the MFC multiplexer
mz_exu           838 ps   19     ``ex1_info_i.pc`` to
                                 ``bp_update_o.last_word``, the add of the
                                 bundle length to the PC
mz_alu           775 ps   17     ``fn_i`` to ``result_o``
mz_dmac          956 ps   21     ``acc_i`` to ``result_o``, the late
                                 accumulator bypass into the EX3 add
mz_mul32         1200 ps  27     ``b_i`` to the first-stage partial product
                                 register
mz_xshift        596 ps   14     ``op_i`` to ``result_o``
mz_lsu           1145 ps  26     ``op_i[0].ag`` to ``dtcm_req_o[0].valid``,
                                 see below
mz_tcm           666 ps   16     ``dtcm_req_i`` to ``sys_write_o`` through
                                 the DTCM bank grant
mz_host          456 ps   9      ``creg_req_i.offset`` to
                                 ``creg_rsp_o.rdata``, the register read
mz_core          1755 ps  38     EX3 shift register of the slot 0 DMAC to
                                 ``retire_o.slot[0].rd_data``
mz_dsp           1816 ps  37     the same path, on to ``trace_o``
===============  =======  =====  ============================================

The longest register-to-register path of a unit is the EX1 operand register
of mz_exu into the first partial-product register of the slot 0 DMAC, at
1739 ps and 34 cells.

The rows come from the runs of commit 3f82b6a, the first runs of the
Results table, except mz_issue, which is the run of commit 9be6ddc. The
mz_lsu row is therefore the first run of that unit, which missed by 32.8 ps,
because the path spent 1,145 ps inside the unit and the port delays leave
1,112 ps (Findings). The later mz_lsu runs are given under Address path of
mz_lsu. The ``acc_i`` path of mz_dmac now starts at a flop inside the unit
(Accumulate path of mz_dmac).

Findings
--------

In the runs of commit 3f82b6a we found one failing path in the units and two
thin margins in the top.

* **mz_lsu, EX1 load address to the DTCM request.** The path ran from
  ``op_i[0].ag`` to ``dtcm_req_o[0].valid`` in 1145 ps and 26 cells. It
  selects the address generator in mz_agu (``ag_addr``), muxes the address
  (``g_ex1[0].addr``), decodes the target and cause (``ex1_dtcm_load``),
  forms ``load_req`` and ``port_claimed``, checks the banks of the two
  store-buffer heads against both load addresses (``bank_free``,
  ``drain_req``, ``drain_port_of_head``) and ends in the request mux. The
  slot 1 copy of the path (``op_i[1].ag`` to ``dtcm_req_o[1].valid``) had
  63.5 ps of slack. At the top the path goes on through the bank grant of
  mz_dtcm to the macro pins and met with 851.9 ps of slack (1878 ps from the
  EX1 operation register to ``we_in`` of a DTCM macro), so the failure came
  from the port budget of the unit. It still set the EX1 budget, because the
  drain choice waited for the EX1 load address.

  The drain choice now uses registered state only, and the request valids
  decode the DTCM and DRAM windows straight from the address sum. ``make
  synth UNIT=mz_lsu`` after that change (commit 5b4f71a), with the D-cache
  port in the unit, gave 32,803 cells and 2,704 flops, and its worst path
  (``op_i[0]`` to ``dtcm_req_o[0].valid``) met with 109.2 ps. The MPU check
  later took that slack, and the later changes in mz_lsu brought the unit to
  380.8 ps (Address path of mz_lsu), which a run on commit a38e610 repeats.
* **mz_dsp, retire trace.** The worst paths of the top end at ``trace_o``,
  which carries the retire record without a register. One starts at the EX3
  shift register of the slot 0 DMAC (``u_core.u_exu.g_ex3_slot[0].g_dmac.
  u_dmac.ex3_sh_q``) and passes the arithmetic shift of the 49-bit sum, the
  clamp, the 34-bit accumulate add and the saturation into
  ``retire_o.slot[0].rd_data`` (130.4 ps of slack, 37 cells). The other
  starts at the EX1 operation register of slot 2 (``ex_op_q``, field
  ``ag``), passes the LSU address and port choice above, the core bank grant
  of mz_dtcm (``core_bank``, ``sys_blocked``, ``sys_gnt_o``) and the system
  write record ``sys_write_o`` into ``trace_o.sys_write`` (139.6 ps of
  slack, 38 cells). Both meet before placement. We expected them to fail in
  layout, because placement had cost mz_fetch 736 ps. The OpenROAD flow
  with the configuration of this note, run on mz_fetch of commit 3f82b6a
  through detailed placement only (there was no ``make pnr`` yet), left
  229.1 ps of setup slack on the BTB training path, against 965.6 ps in
  ``make synth UNIT=mz_fetch``.

  The trace port of mz_dsp now leaves through a register, which ends both
  paths at a flop. The table above was measured before that change and
  before the loop back-edge work in fetch and commit, and the later runs of
  ``make synth`` on the top (Top-level runs) include both.
* **Reset used as data.** Every net of the top with more than 200 loads is a
  reset net (``sys_rst_n``, ``core_rst_n`` and two internal copies, the
  largest with 8646 loads). The synchronized system reset ``sys_rst_n`` (1673
  loads on one inverter) reaches data logic as well as reset pins, among it
  the system write path of mz_dtcm into ``trace_o`` and the write-back row
  register ``wb_row_q`` of mz_dtcm. Timed in ``make synth`` with the nets as
  synthesized, these paths have -7988 ps of slack. They meet with the
  buffer-tree model of the Constraints section, which the first top-level
  layout must confirm.

  We then took the reset nets off all data paths. mz_dtcm granted core
  accesses only while its reset input was high, and mz_tcm stalled its system
  port on the same input. Both now open their ports from one flop in mz_tcm
  that the reset clears and the first clock after it sets, so the grant paths
  start at a flop. After the system reset the ports open one cycle later.
  No requester sees this, because the core is held until RUN and a host, DMA
  or debug request takes more than one cycle to reach mz_tcm. The internal
  debug reset flop of mz_debug held its value through a mux, so its net fed
  data logic as well. It is now loaded from the next state of the reset
  sequence.

  ``make elab`` now checks the rule on the flattened top. Every net on the
  reset pin of a flop may reach only reset pins, the flops of mz_reset_sync and
  a gate whose output is again such a net (the core reset, which ANDs the
  system reset with the flop of the sequencer, and the input of the debug
  synchronizer). The check passes on the current RTL. It failed on each of
  three scratch copies that put back one old line and were not committed:
  the grant line of mz_dtcm, the stall line of mz_tcm and the debug reset
  flop of mz_debug.

  The debug reset is still one flop that drives all registers of mz_debug,
  945 flop bits in 58 registers with the ninth counter (``make elab`` prints
  them in ``build/elab/yosys.log``, before synthesis removes constant bits).
  It asserts and releases synchronously to ``clk_i``, so its buffer tree must
  meet recovery and removal within one cycle at each flop, like the trees of
  ``sys_rst_n`` and ``core_rst_n``. Each unit layout times recovery and
  removal on its own part of these trees (Sign-off figures). No layout of the
  top has timed a whole tree.

The top has 501,852 cells in the flat ``make synth`` of commit ae52184, so
``make pnr`` has to run unit by unit.

Layout
------

``make pnr UNIT=<module>`` takes one unit through the OpenROAD flow
(synthesis, floorplan, placement, clock tree, global and detailed routing and
the final report) with the ``syn/config.mk`` and ``syn/constraint.sdc`` of
``make synth``. Every run starts again from synthesis. The final report of the
flow extracts the routed parasitics with OpenRCX. ``syn/signoff.tcl`` then
times the unit at both corners with recovery and removal checks switched on,
because the flow leaves them off, and counts the routed nets and the cells.

``syn/pnr_table.py`` reads that report and the last violation count of the
router into one row per unit. It fails when a report, a line or a figure is
missing or a line does not parse. ``make pnr-table PNR_UNITS="..."`` prints
the rows of the units laid out in the same build folder, and exits with 1
when one of them misses a sign-off figure:

- a net is left unrouted
- the router leaves a violation
- setup, hold, recovery or removal slack is negative at either corner

The flow places every input and output pin on the die edge and applies the
port delays of the constraint file, so a unit is timed in layout against the
same budgets as in ``make synth``.

Port clock
~~~~~~~~~~

The port delays are budgets against the clock at a flop of the neighbouring
unit, which the top clocks from the same balanced tree. Before the clock tree
is built, both ends of a port path see the ideal clock. Once it is built, the
clock reaches the flops of the unit after the insertion delay, while the port
delays still count from the ideal clock at ``clk_i``. A minimum input delay of
50 ps then meets a capture clock that arrives 150 to 300 ps late, and every
input that a register takes without logic fails hold. A reg-to-out path loses
the insertion delay, which a neighbouring flop on the same tree would give
back.

This hold failure stopped the first run of mz_lsu (mz_lsu, below) in the
repair after clock tree synthesis. The repair found 3,780 failing hold endpoints (worst -274.4 ps),
nearly all of them bits of ``region_q``, the registered copy of the active MPU
set, which mz_lsu takes straight from its ports. It reached the buffer limit
of the resizer after 8,299 hold buffers, with the worst endpoint still at
-99.5 ps. The mz_tcm hold failure (mz_tcm, below) has the same form.

We therefore switch off the repair of the flow after the tree
(``SKIP_CTS_REPAIR_TIMING = 1``) and run ``syn/io_reference.tcl`` as its
``POST_CTS_TCL`` hook. The hook sets the same port delays again with
``-reference_pin`` on the clock pin of the unit register whose insertion delay
is the median at WC, and then runs the repair and legalization that the flow
would have run. The budgets (833.1 ps maximum, a minimum of 50 ps on inputs
and of -50 ps on outputs) are unchanged, and the steps after the tree (global
routing repair, final report and ``syn/signoff.tcl``) read the referred
constraints. A port path then sees the skew of the tree rather than its
insertion delay, as it will in the top. The reference makes in-to-reg setup
harder by the insertion delay and reg-to-out setup easier by the same amount.

To try the hook, we built the tree again on the placed mz_mpu of the ``make
pnr UNIT=mz_mpu`` run on commit 1311bee (sinks from 234.2 to 250.3 ps at WC)
and timed it before and after the hook:

===================================  ================  ===================
Figure                               Ideal port clock  Referred port clock
===================================  ================  ===================
Worst hold slack at WC (ps)          -183.8            43.3
Worst hold slack at BC (ps)          -105.2            45.2
Hold buffers inserted by the repair  739               0
===================================  ================  ===================

The 739 buffers are those of the repair of the flow on the same placement.
With the referred delays the repair found no setup or hold violation.

Die and placement
~~~~~~~~~~~~~~~~~

The die is sized for 40% utilization, with 2 um macro halos and a placement
density of 0.60. Five units have their own settings in ``syn/config.mk``:

========  ====================================  ==========================================
Unit      Setting                               Reason
========  ====================================  ==========================================
mz_tcm    fixed macro arrays, 426 x 388 um die  48 macros with little logic, see below
mz_host   30% utilization, density 0.50         routing did not converge at 40%
mz_mpu    30% utilization, density 0.50         6,894 violations after the first detailed
                                                routing pass at 40%
mz_issue  pins one track apart                  6,604 port bits, 5,312 pin positions at
                                                the default two tracks
mz_lsu    30% utilization, density 0.50         2,044 violations after the third detailed
                                                routing pass at 40%
========  ====================================  ==========================================

Sign-off figures
~~~~~~~~~~~~~~~~

No layout, netlist or log is committed.

The units below are laid out with the constraints of this note (2777 ps,
minimum output delay -50 ps) and meet every figure.

==============  ======  ======  ==========  ====  ===========  ===  ========  ========  ========  ========  ========  ========  ========  =======
Unit            Cells   Macros  Area (um2)  Util  Nets routed  DRC  WC setup  WC TNS    WC hold   BC setup  BC hold   Recovery  Removal   Commit
                                            (%)                     (ps)      (ps)      (ps)      (ps)      (ps)      (ps)      (ps)
==============  ======  ======  ==========  ====  ===========  ===  ========  ========  ========  ========  ========  ========  ========  =======
mz_irq          5,563   0       701.9       43.7  all 5,670    0    450.1     0.0       35.2      809.9     3.3       1,471.1   45.4      ad759a2
mz_axi_arb      4,281   0       507.8       44.3  all 4,939    0    178.3     0.0       0.0       683.6     0.0       1,446.0   42.2      ad759a2
mz_debug        7,521   0       912.6       44.2  all 7,747    0    365.5     0.0       32.3      753.4     4.3       1,906.1   32.3      ae52184
mz_dcache_wb    6,112   0       875.8       42.3  all 6,340    0    825.9     0.0       42.5      977.2     8.4       1,906.8   42.5      ad759a2
mz_icache       37,331  12      16,815.6    40.6  all 39,634   0    167.9     0.0       27.4      616.2     5.2       1,140.4   27.4      ae52184
mz_dcache_mshr  26,736  0       3,386.3     40.3  all 27,053   0    180.7     0.0       37.6      594.2     9.0       1,625.9   37.6      ad759a2
mz_mpu          22,693  0       2,632.9     31.9  all 22,715   0    212.5     0.0       44.4      623.8     1.2       1,215.2   44.4      ad759a2
mz_dma          33,210  0       4,072.4     41.2  all 33,450   0    612.6     0.0       28.3      888.2     7.3       1,232.4   40.0      ae52184
mz_host         26,478  0       3,383.3     32.2  all 27,287   0    318.8     0.0       48.7      702.7     5.9       1,254.1   48.7      cdbedf3
mz_exu          56,310  0       6,637.4     40.6  all 57,384   0    246.4     0.0       4.6       789.3     2.7       1,256.7   41.0      cdbedf3
mz_issue        60,485  0       6,964.7     44.1  all 61,717   0    22.1      0.0       31.5      571.3     5.2       1,142.3   31.5      cdbedf3
mz_fetch        46,064  0       5,530.5     40.7  all 47,406   0    34.5      0.0       47.8      1,117.7   16.2      1,374.1   47.8      cdbedf3
mz_lsu          39,354  0       4,953.3     31.5  all 40,724   0    65.2      0.0       33.6      661.8     17.6      1,219.4   47.4      cdbedf3
==============  ======  ======  ==========  ====  ===========  ===  ========  ========  ========  ========  ========  ========  ========  =======

Cells counts the standard cells after layout without fill and tap cells, and
Area counts their area with the macros. Recovery and Removal give the worst
slack over both corners. Each row comes from ``make pnr UNIT=<unit>`` followed
by ``make pnr-table PNR_UNITS=<unit>`` on the commit in the last column, and
every row is timed with the port clock reference (Port clock, above). The
mz_dma row is the reduced unit with 2 channels and 2 buffer slots (``make pnr
UNIT=mz_dma PNR_SIZE=reduced``), and the mz_fetch row the reduced unit with 8
BTB entries (``make pnr UNIT=mz_fetch PNR_SIZE=reduced``, Reduced runs). The
RTL of mz_irq, mz_axi_arb, mz_dcache_wb, mz_dcache_mshr and mz_mpu is the
same on the current commit as on ad759a2, and that of every other unit of the
table differs from its commit in comments only.

The minimum output delay of -50 ps gives every output a hold requirement of
50 ps after the clock edge, and the repair after clock tree synthesis buffers
the outputs that a flop drives directly up to that figure. The hold slack at
BC is therefore a few picoseconds in most rows. The repair after global
routing sees estimated parasitics, and detailed routing can take a few
picoseconds from a path that it left just above zero. Since commit cdbedf3
every repair therefore aims 10 ps past zero hold slack
(``HOLD_SLACK_MARGIN`` in ``syn/config.mk``), and the repairs of mz_issue
also aim 20 ps past zero setup slack (``SETUP_SLACK_MARGIN``). The rows on
commits ad759a2 and ae52184 were laid out without these margins.

The first layouts of mz_issue and mz_exu at these constraints, without the
margins, routed every net without a router violation but missed hold at BC
on outputs:

==========  =======  ======  ========  ============  ======================
Unit        Commit   Cells   WC setup  BC hold (ps)  Worst hold endpoints
                             (ps)
==========  =======  ======  ========  ============  ======================
mz_issue    9be261c  60,053  0.5       -3.2          ``retire_o`` bits
                                       (TNS -37.1)
mz_exu      565b88b  56,118  246.4     -0.9          ``ex2_imm_data_o`` bits
                                       (TNS -1.4)
==========  =======  ======  ========  ============  ======================

The worst setup path of that mz_issue run, 0.5 ps at WC, ran from
``dbg_i[39]`` to ``dbg_o[15]``. The RTL of both units is the same on 9be261c,
565b88b and cdbedf3 but for comments, so the rows of cdbedf3 are the second
layouts of the same logic with the margins.

mz_issue is laid out whole, 60,485 cells at 44.1%, with its pins one track
apart (Die and placement, above). Its worst setup path at WC, 22.1 ps, runs
from ``dbg_i[39]`` to ``dbg_o[27]``, an input-to-output path that has only the
1,110.8 ps between the two port budgets. Its worst hold path at BC (5.2 ps)
ends at ``ex_op_o[1724]``.

mz_exu is laid out whole, 56,310 cells at 40.6%. Its worst setup path at WC
(246.4 ps) ends at ``wb_data_o[68]``, the late accumulator result of a DMAC on its way to
the write-back, and its worst hold path at WC at ``mem_op_o[139]``.

The reduced mz_fetch, with 8 BTB entries, has 46,064 cells at 40.7%. Its
worst setup path at WC (34.5 ps) runs from ``f1_addr_q[17]`` into
``u_loop_buffer.present_q[9]``, and its worst hold path at BC (16.2 ps) ends at
``bundle_o[289]`` (mz_fetch, below).

mz_lsu is laid out at 30% (mz_lsu, below), 39,354 cells. Its worst setup
path at WC (65.2 ps) runs from ``op_i[69]`` into ``ex2_q[12]``, and its worst
hold path at BC (17.6 ps) ends at ``ag_retire_o[68]``.

The reduced mz_dcache, the 8 KB unit without u_mshr and u_wb
(``make pnr UNIT=mz_dcache PNR_SIZE=reduced``, commit 7d034d4), routed every
net (31,501) without a router violation and meets hold, recovery and removal
and setup at BC (543.6 ps), with 30,185 cells and 8 macros. It misses setup
at WC by 20.7 ps on one endpoint, the combinational store grant from
``store_req_i[78]`` to ``store_gnt_o``, an input-to-output path that has only
the 1,112 ps between the two port budgets at 2780 ps. It is therefore not in
the table above, and the miss is listed in the known issues.

mz_btb alone (mz_fetch, below) and the cut mz_dcache were both laid out a
second time. mz_btb on commit 4e9eb47, with every
entry comparing its own tag, has 40,251 cells, routes every net without a
router violation and meets hold (37.3 ps at WC, 39.0 ps at BC), recovery and
removal, but misses setup at WC by 11.4 ps (TNS -26.4 ps) from
``lookup_word_addr_i[9]`` to ``target_o[7]``. The cut mz_dcache on commit
22f9492, with a store compare for every tag, has 32,952 cells and routes
cleanly, but misses setup at WC by 30.5 ps (TNS -105.1 ps) from
``u_mshr_ready_set_o[0]`` to ``u_wb_alloc_line_i[22]``, a path between the
two cut instances, and its BC hold is 13.1 ps. Both misses are on
input-to-output paths and are listed with their best figures in the known
issues. These runs, like those of mz_tcm below, were timed at the
earlier clock of 2780 ps with a minimum output delay of +50 ps, and they have
not been laid out at the current constraints.

The runs took the times below. Peak is the memory of detailed routing where
it was recorded, and the last column gives the violations left after each
detailed routing pass. Runs before ad759a2 were timed at 2780 ps with a
minimum output delay of +50 ps.

==============  =======  =========  =======  =========  ===========================================
Unit            Commit   Run on     Minutes  Peak (GB)  Violations after each detailed routing pass
==============  =======  =========  =======  =========  ===========================================
mz_irq          4e9eb47  3 threads  10       2.7        1,564, 151, 85, 0
mz_axi_arb      4e9eb47  3 threads  9        2.5        1,278, 140, 171, 7, 0
mz_debug        4e9eb47  3 threads  12       3.2        1,901, 205, 137, 1, 0
mz_host         8594ca6  4 threads  29                  5,464, 477, 207, 10, 0
mz_dcache_wb    4e9eb47  3 threads  9        2.9        947, 43, 19, 0
mz_fetch        75231de  6 threads  49       14.8       15,083, 2,585, 1,766, 48, 1, 0
mz_icache       8594ca6  4 threads  65       19.5       13,688, 2,301, 1,732, 83, 11, 11, 0
mz_dcache_mshr  8594ca6  4 threads  36       9.2        9,003, 1,359, 980, 10, 0
mz_mpu          8594ca6  8 threads  27       8.7        6,378, 978, 687, 25, 4, 4, 0
mz_btb          8594ca6  4 threads  67       14.4       14,626, 2,422, 1,928, 42, 3, 3, 0
mz_exu          a96dc4d  6 threads  68       18.4       24,472, 7,412, 6,482, 588, 86, 8, 2, 2, 0
mz_dma          a96dc4d  6 threads  27       10.1       7,027, 742, 482, 9, 0
mz_issue        d8c4b5a  6 threads  77       19.1       25,239, 5,106, 4,115, 211, 16, 0
mz_dcache       7d034d4  6 threads  67       14.3       21,201, 5,838, 5,335, 232, 10, 1, 1, 0
mz_btb          4e9eb47  6 threads  66       14.3       15,447, 3,045, 2,326, 73, 8, 8, 0
mz_dcache       22f9492  6 threads  60       15.0       19,095, 4,374, 3,980, 110, 1, 0
mz_irq          ad759a2  2 threads  18       2.3        1,414, 154, 109, 1, 0
mz_axi_arb      ad759a2  2 threads  12       1.9        1,286, 187, 100, 0
mz_dcache_wb    ad759a2  2 threads  14       3.3        1,020, 56, 16, 2, 2, 0
mz_mpu          ad759a2  4 threads  36       8.2        6,232, 997, 541, 7, 0
mz_dcache_mshr  ad759a2  4 threads  53       8.8        8,454, 1,407, 980, 5, 0
mz_debug        ae52184  3 threads  17       3.1        2,104, 196, 175, 0
mz_dma          ae52184  3 threads  62       10.2       7,447, 856, 551, 9, 0
mz_icache       ae52184  8 threads  65       16.3       13,316, 2,508, 1,972, 90, 3, 3, 0
mz_issue        9be261c  8 threads  68       19.7       22,406, 4,114, 3,522, 179, 22, 1, 0
mz_exu          565b88b  8 threads  58       19.0       24,518, 7,384, 6,945, 605, 73, 15, 10, 10, 0
mz_host         cdbedf3  2 threads  43       9.0        5,606, 467, 179, 0
mz_exu          cdbedf3  8 threads  51       19.4       23,837, 7,539, 6,310, 554, 62, 9, 9, 0
mz_host         cdbedf3  8 threads  19       11.1       5,606, 467, 179, 0
mz_issue        cdbedf3  8 threads  57       19.5       22,590, 4,227, 3,548, 165, 18, 0
mz_issue        cdbedf3  8 threads  50       19.8       22,590, 4,227, 3,548, 165, 18, 0
mz_fetch        cdbedf3  8 threads  40       15.8       15,476, 2,583, 1,964, 55, 7, 2, 2, 0
mz_lsu          cdbedf3  8 threads  35       16.1       12,039, 2,075, 1,484, 53, 2, 0
==============  =======  =========  =======  =========  ===========================================

The runs on ad759a2 and ae52184 shared the machine with each other, with the
flat synthesis of the top and with simulations, two to three at a time. From
9be261c on, a run routed alone, with at most the steps before detailed
routing or a gate-level build of another run beside it, on a machine of 8
cores and 24 GB. A first reduced mz_fetch run on cdbedf3, on six threads,
was stopped by the out-of-memory killer of the kernel in its first detailed
routing pass, at 15.2 GB, while the first mz_host run routed beside it, and
gave no row. The builds of the first mz_issue and mz_host runs on cdbedf3
were lost with the machine before their netlists ran at gate level, and both
units were laid out again on the same commit. Each pair gave the same row,
and the two mz_issue runs the same violation counts. The first mz_exu run on
cdbedf3 was stopped in clock tree synthesis and taken on from its placement
by the same make targets. Minutes of the runs on cdbedf3 on eight threads are
the sum of the steps of the flow, which leaves out the time a run waited for
another to leave detailed routing, and count both parts of that mz_exu run.

mz_irq, mz_axi_arb, mz_debug and mz_host were first laid out against the
ideal clock at their ports and have since been laid out again with the
reference. Those first runs met as below. mz_irq, mz_axi_arb and mz_debug
took 60 to 80 minutes and mz_host 112 minutes, on two cores of a machine that
other jobs kept busy.

==========  =======  ======  ========  =======  =======
Unit        Commit   Cells   WC setup  WC hold  Removal
                             (ps)      (ps)     (ps)
==========  =======  ======  ========  =======  =======
mz_irq      9db0dc4          456.8     0.8
mz_axi_arb  9db0dc4          172.3     5.0
mz_debug    e5ebef5  7,778   320.9     14.3     19.0
mz_host     b12923b  30,694  277.8     81.1
==========  =======  ======  ========  =======  =======

In the second run of mz_debug the port delays are referred to a sink at
149.0 ps (sinks from 144.6 to 154.1 ps at WC). The internal reset of
mz_debug, one flop that drives all registers of the unit, meets recovery and
removal after clock tree synthesis.

Each routed netlist also runs lockstep tests in place of its RTL inside the
RTL top (``make gls UNIT=<unit> GLS_TEST=<test>``, Gate level), and the log
of each run below matched that of the same test on the RTL top line for
line. The runs use the flop models of ``dv/gls/asap7_seq.v`` and seed 1.
Netlist gives the commit of the layout and RTL top the commit of the top it
ran in. The RTL and the testbench of the top are the same on 4e3bb5d, on
cdbedf3 and on the current commit, and the RTL is that of ae52184 but for
comments.

==============  =======  =======  ================================================  ======
Unit            Netlist  RTL top  Test                                              Result
==============  =======  =======  ================================================  ======
mz_irq          ad759a2  4e3bb5d  ``irq_latency``                                   pass
mz_axi_arb      ad759a2  4e3bb5d  ``dram_data``, ``irq_latency``                    pass
mz_debug        ae52184  4e3bb5d  ``debug_session``, ``debug_reset_mem_data``,      pass
                                  ``irq_latency``
mz_dcache_wb    ad759a2  4e3bb5d  ``dram_smoke``, ``irq_latency``                   pass
mz_dcache_mshr  ad759a2  4e3bb5d  ``dram_data``                                     pass
mz_mpu          ad759a2  4e3bb5d  ``mpu_faults``, ``irq_latency``                   pass
mz_icache       ae52184  4e3bb5d  ``icache_split``, ``icache_error_refetch``        pass
mz_host         cdbedf3  cdbedf3  ``host_bursts``, ``host_cmd_errors``,             pass
                                  ``irq_latency``
mz_exu          cdbedf3  cdbedf3  ``fir64``, ``isa_dmac``, ``random``               pass
mz_issue        cdbedf3  cdbedf3  ``fir64``, ``random``, ``debug_step_dram_load``,  pass
                                  ``debug_break_replay``, ``debug_reset_step``
mz_lsu          cdbedf3  cdbedf3  ``fir64``, ``random``, ``dram_data``,             pass
                                  ``mpu_faults``
==============  =======  =======  ================================================  ======

The netlists of mz_irq, mz_axi_arb, mz_debug and mz_dcache_wb also ran
together in one build on the top of 4e3bb5d (``make gls
UNIT=mz_irq,mz_axi_arb,mz_debug,mz_dcache_wb``), where ``irq_latency``,
``dram_data``, ``debug_session`` and ``dram_smoke`` pass. Each mz_exu,
mz_issue, mz_lsu and mz_host run took 4 to 9 minutes, the Verilator builds
of the netlist top and of the RTL top included.

``irq_latency`` first failed with the mz_axi_arb netlist alone, the mz_debug
netlist alone and the four together, at cycle 187,010 (pc 0x22a4), where the
load of COUNT of DMA channel 0 after the abort of the ping-pong chain read 7
and the testbench allowed only 8. The abort had reached the channel while it
waited for the last system-port response of its eighth descriptor, so the
run ended one descriptor short, which the DMA microarchitecture (Abort)
allows. The DMA model of the testbench did not allow it, and the RTL showed
the same failure at seed 11. With the model corrected (commit 4b6d1f6) the
test passes on the RTL at seeds 1 to 12 and on these netlists.

Both netlists then took other cycles than the RTL from an OVL_COMMIT at cycle
66,469 on, the same for both. The cause was in the testbench. Its two memory
models drew their ready, valid and latency choices from the one ``$urandom``
stream of Verilator in two always blocks of their own, and in the builds with
either netlist Verilator ran the block of the DMA model before that of the
cache model. From the first cycle after reset each model therefore got the
numbers the other model had in the RTL run. Both ports were idle until the
first DMA bursts of the test, and the first port of the design that differed
was ``dma_req_o`` at cycle 66,262, where ARVALID of the second read burst
stayed high one cycle longer than on the RTL because ARREADY came in other
cycles. The builds with the mz_irq, mz_mpu and mz_dcache_wb netlists kept the
order of the RTL build. Both models now take the edge in one block of the
testbench, cache model first (verification note, Testbench), which keeps the
stimulus of the RTL runs. ``irq_latency`` at seed 1 then gives the same log
with either netlist as on the RTL.

The reduced mz_dma netlist of commit ae52184 passes ``make gls-dma-reduced``,
which runs tb_dma at 2 channels and 2 buffer slots on seeds 1 to 3, once
with the random rounds alone and once with the directed checks of ``make
test-dma-checks`` (``+directed=1``) ahead of them. The reduced mz_fetch
netlist of commit cdbedf3 passes ``make gls-fetch-reduced``, which runs
tb_fetch at 8 BTB entries in each of its seven modes on seeds 1 to 3, 21 runs
in 8 minutes. Neither reduced netlist can take the place of the full unit in
the lockstep top, so both run in their unit testbenches at their own sizes
(``make gls-dma-reduced BUILD=<build of the layout>``, ``make
gls-fetch-reduced FETCH_GLS_NETLIST=<netlist>``), with the Verilator cell
models of ``make gls``, as ``make test-dma-reduced`` and ``make
test-fetch-reduced`` run the RTL.

The testbench is built with ``-Wno-PINNOTFOUND`` (Gate level), so a port that
was renamed since the layout would be left unconnected without an error. The
netlists of cdbedf3 were synthesized from the RTL of the top they ran in, and
a scratch comparison of the port names, directions and widths of the mz_exu,
mz_issue, mz_host and mz_lsu netlists with those of the RTL units found them
the same. The ports of the ad759a2 and ae52184 netlists were not compared in
that way, and an unconnected port of theirs would show only where a test
drives or reads it.

The mz_issue netlist of an earlier layout first failed ``fir64`` and
``random`` at seed 1 with wrong register write data, while the RTL passed
both. The ASAP7 flop models are UDP tables, which Verilator 5.052 evaluates
as blocking updates, and it removes the buffers between two flops. The EX3
copy of the operation register of mz_issue, fed from its EX2 copy through
inverters alone, therefore took the EX2 value of the same edge. The lockstep
half of ``make gls`` now replaces the sequential cell file of the
platform with ``dv/gls/asap7_seq.v``, in which the two flops that the
netlists use update with nonblocking assignments, and a netlist with any
other sequential cell does not build.

The netlist of mz_btb (commit 4e9eb47), which stands in for the full BTB of
mz_fetch but misses its layout target, passed ``fir64`` in the top of that
commit, before ``make gls`` compared the log with the RTL. The cut mz_dcache
has the pins of u_mshr and u_wb as ports and is built at 8 KB, so it cannot
stand in for the unit in ``make gls`` (Reduced runs, below).

mz_tcm
~~~~~~

mz_tcm holds 16 fakeram7_2048x39 macros (DTCM) and 32 fakeram_256x128 macros
(ITCM), 99,135 um2 in all, beside about 2,500 um2 of cells. None of the three
runs of ``make pnr UNIT=mz_tcm`` finished:

===  =======  =====  ===========  ==================================================
Run  Commit   Halo   Utilization  Stopped in
===  =======  =====  ===========  ==================================================
1    d12e2c5  2 um   40%          detailed placement
2    f6f6a43  10 um  40%          macro placement (MPL-0040)
3    d3a91fa  5 um   30%          the repair after clock tree synthesis
===  =======  =====  ===========  ==================================================

- In the first run, 247 buffers that the resizer had added for slew at the
  macro pins could not be placed legally. The tapcell step of the platform
  cuts the cell rows 2 um around each macro, so two neighbouring macros with
  2 um halos have no row between them. We take this to be the cause, but the
  logs of the run were not kept.
- In the second run the die was 508 um square, and the macros with their
  halos took 242,613 um2 of the 253,726 um2 core.
- The third run has a die of 586 um, in which the macros with halos take
  166,074 um2 of the 338,361 um2 core. It placed all cells, but after clock
  tree synthesis the setup repair of the flow stopped at -1,106.7 ps (at
  ``region4_req_o[0]``), and its hold repair, with 6,412 failing endpoints,
  left the worst one at -806.1 ps for 700 iterations. We stopped the run
  there.

We then built the clock tree again on the placed design of the third run with
``syn/cts_paths.tcl`` and timed it with placement parasitics before any
repair. The script runs in the build folder of a placed unit through the
``run`` target of the flow:

.. code-block:: sh

   make -f $FLOW_HOME/Makefile DESIGN_CONFIG=$PWD/syn/config.mk \
     WORK_HOME=$PWD/build/pnr DESIGN_NAME=mz_tcm \
     RUN_SCRIPT=$PWD/syn/cts_paths.tcl run

The rebuilt tree of the third run gives these figures:

* The clock reaches the flops after 673 ps and the macros after up to
  1,368 ps. The ``clk_i`` pin sits on the die edge, about 400 ps of wire
  buffers away from the root of the tree, and the macro tree spans the die.
* The worst setup path at WC (-1,600.4 ps) runs from the ITCM macro
  ``u_itcm.g_region[2].g_ram.u_ram.g_macro[2]`` (``rd_out[40]``) to
  ``region4_req_o[40]``. It starts 1,331 ps late and spends 649 ps in one
  buffer stage on the wire from the macro to the logic.
* The worst register-to-register path at WC (-543.7 ps) runs from
  ``rd_out[111]`` of the same macro through the write merge back to its
  ``wd_in[111]``, about 1,900 ps of it in wire buffers.
* The worst hold path at BC (-661.8 ps) runs from ``dtcm_req_i[39]`` to
  ``u_dtcm.wb_data_q[159]``. The data arrives after 236 ps and the clock
  after 887 ps.

The logic of these paths met in ``make synth UNIT=mz_tcm`` by 445.7 ps. The
loss is clock latency and wire, which makes it a floorplan problem rather
than an RTL one. The port delays of the unit assume an ideal clock at
``clk_i``, which a block of 0.34 mm2 with its clock pin on the edge cannot
give. The miss is listed in the known issues.

Floorplan
^^^^^^^^^

Since the third run, ``syn/tcm_macros.tcl`` (``MACRO_PLACEMENT_TCL``) places
the macros of mz_tcm in fixed arrays in place of the macro placer, and the die
is sized from those arrays with ``DIE_AREA`` and ``CORE_AREA`` in place of a
utilization:

* The ITCM fills the upper half of the core and the DTCM the lower half.
  A vertical spine of 20.6 um splits each half into two quadrants, and a band
  of 40.6 um between the halves holds the shared logic.
* Every macro has its pins on one long edge. The columns therefore stand in
  back-to-back pairs, and the pin edges of two neighbouring pairs face one
  channel that opens onto the band.
* Each DTCM bank has a channel of its own (8 um), with half 0 on its left.
  Each ITCM region has two channels (15.2 um), each with two stacked macros on
  either side. The DTCM macros are flipped so that their read data pins face
  the band.
* A ring of 4 um separates the arrays from the core edge. With the 2 um core
  margin, the die is 426 x 388 um (0.165 mm2), against 586 um square in the
  third run.

``syn/tcm_pins.tcl`` (``IO_CONSTRAINTS``) puts each bus in a segment of its
own at the middle of the edge that faces its logic, with a pitch of 0.25 um:

======  ========================================================================
Edge    Ports
======  ========================================================================
Top     ``fetch_req_i``, ``fetch_rsp_o``, ``region4_req_o``, ``region4_rdata_i``
Bottom  ``dtcm_req_i``, ``dtcm_rsp_o``, ``dtcm_sys_claim_o``
Left    ``sys_req_i``, ``clk_i`` at the middle of the edge, ``rst_ni``,
        ``sys_rsp_o``
Right   ``itcm_write_o``, the region state ports, ``itcm_ways_i``,
        ``sys_write_o``
======  ========================================================================

Fourth run, placement and clock tree only
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

We ran the flow on this floorplan through clock tree synthesis (the
``floorplan``, ``place`` and ``cts`` targets of the flow with
``DESIGN_NAME=mz_tcm``, on two cores). Nothing was routed, so this is not a
layout result and the known issue stands. Ten passes of the routability mode
of the global placer took 30 minutes and brought its estimate of the weighted
routing congestion down from 1.077 to 1.038, and we then switched that
mode off (``GPL_ROUTABILITY_DRIVEN=0`` on the command line).

The timing-driven placer put most of the logic in the two spines, the ITCM
hub near the ``region4`` and fetch pins at the top and the DTCM logic near
its core ports at the bottom, and little of it in the band. The clock tree
of the flow has four buffer levels to every sink. The macros now arrive
within the spread of the flops, but the latency is still high. Note that
``clk_i`` sits about 210 um from the middle of the die, where the sinks are
centred.

The tree was then built again on the placed design with
``syn/cts_paths.tcl`` and timed with placement parasitics before any repair,
as for the third run. For the last column, a scratch copy of the same steps
(not committed) also set the port delays as ``syn/io_reference.tcl`` does
before its repair, referred to the register of median insertion delay
(699.5 ps at WC). Latencies are the clock arrival at the register and macro
clock pins at WC:

==================================  ==============  ==============  ==============
Figure                              Third run       Fourth run      Fourth run,
                                                                    referred
==================================  ==============  ==============  ==============
Die (um)                            586 x 586       426 x 388       426 x 388
Clock latency at WC, flops (ps)     673             592 to 898      592 to 898
Clock latency at WC, macros (ps)    up to 1,368     572 to 859      572 to 859
Worst setup slack at WC (ps)        -1,600.4        -371.5          -68.1
Worst reg-to-reg setup at WC (ps)   -543.7          961.4           961.4
Worst hold slack at WC (ps)         not recorded    -701.8          -44.7
Worst setup slack at BC (ps)        not recorded    462.0           462.0
Worst hold slack at BC (ps)         -661.8          -499.5          -84.5
==================================  ==============  ==============  ==============

Every register-to-register path meets setup. Against the ideal clock at
``clk_i`` the worst setup path at WC runs from ``select_q`` of ITCM region 0
through the read mux of the region to ``sys_rsp_o[42]``, and the worst hold
path at BC from ``fetch_req_i[32]`` to ``u_itcm.fetch_valid_q``. Both lose
the whole insertion delay.

With the referred port delays, the worst setup paths end at
``sys_rsp_o[131]`` (-68.1 ps), ``sys_write_o`` and ``itcm_write_o``. These
outputs carry the system grant, which mz_tcm forms combinationally from
``sys_req_i`` and the DTCM core requests, so the reference does not change
them. Their ports sit on three different edges, and each path crosses to the
logic in the middle and back. The worst hold paths at BC end at the address
pins of DTCM bank 3.

The ``cts`` target of the flow ran ``syn/io_reference.tcl`` on its own tree
(reference 696.0 ps at WC, sinks 573.9 to 893.8 ps). Its setup repair started
at -70.9 ps on 144 endpoints and stayed between -8.5 and -10.3 ps at
``sys_write_o[32]`` from its 140th pass to its 270th. We stopped it there,
before the hold repair, so the run left no ``4_cts.odb``. Placing the ports
of these combinational paths closer together in ``syn/tcm_pins.tcl`` has not
been tried yet.

mz_host
~~~~~~~

mz_host has 1,680 port bits and 3,190 flops. It has had three runs of ``make
pnr UNIT=mz_host``:

- The run on commit d12e2c5, at 40%, was stopped in detailed routing after an
  hour without converging, to free the machine for a CI run. Its logs were
  not kept.
- The run on commit b12923b, at 30% utilization and a placement density of
  0.50, met every sign-off figure against the ideal port clock (Sign-off
  figures, above). The lower utilization gives a die of 107 um in place of
  about 92 um at 40%.
- The run on commit 8594ca6, with the same settings and the port clock
  reference, is the row of the table. Its worst setup path at WC runs from
  ``creg_req_i[35]`` to ``creg_rsp_o[24]``.

In the run on commit b12923b, global routing had no overflow and used 14% of
the tracks. Detailed routing took 81 minutes on two cores and converged in its
seventh pass:

=====  ==========
Pass   Violations
=====  ==========
1      5,931
2      500
3      242
4      10
5      2
6      2
7      0
=====  ==========

Most violations of the first pass were end-of-line keep-out, spacing and
shorts on M2 at the cell pins. The run on commit d12e2c5 was stopped after
about an hour of routing, which this run needed as well, so we cannot tell
whether the 92 um die would have converged.

mz_mpu and mz_icache
~~~~~~~~~~~~~~~~~~~~

``make synth UNIT=<unit>`` on commit 0501e17 gives the sizes below:

=========  =======  ==========  =====  ==========
Unit       Cells    Area (um2)  Flops  Slack (ps)
=========  =======  ==========  =====  ==========
mz_mpu     20,822   2,481.9     2,079  675.3
mz_icache  32,507   16,017.5    2,318  517.5
=========  =======  ==========  =====  ==========

mz_mpu has had five runs of ``make pnr UNIT=mz_mpu``:

- The run on commit b12923b, at 40% on a die of 83 um, went through clock
  tree synthesis and global routing, which had no overflow and used 21% of
  the tracks. After global routing the unit met with 228.5 ps of setup slack
  at WC (``creg_req_i[41]`` to ``creg_rsp_o[26]``), 17.8 ps of hold slack and
  29.0 ps of removal slack at BC, with estimated parasitics. The first pass
  of detailed routing took 26 minutes and left 6,894 violations. We stopped
  the run there, because the remaining passes could not end in the time
  left.
- The run on commit 1311bee, at 30% utilization and a placement density of
  0.50, was stopped in detailed routing when the port clock reference came
  in. Its placement served to try the reference (Port clock, above).
- The run on commit d3e30d1, with the same settings and the reference, had a
  die of 95 um and needed no repair after the clock tree. Global routing had
  no overflow and used 17.6% of the tracks, and after it the unit met with
  240.3 ps of setup slack at WC, 54.1 ps of hold slack at BC and 47.5 ps of
  removal slack, with estimated parasitics. The first pass of detailed
  routing left 6,378 violations. We stopped the run in the second pass,
  because it shared the machine with the detailed routing of mz_lsu and the
  flat synthesis of the top, and the three left less than 500 MB of the
  24 GB free.
- The run on commit 8594ca6, with the same settings, met every sign-off
  figure at 2780 ps. Its worst setup path at WC ran from ``creg_req_i[41]``
  to ``creg_rsp_o[27]`` (227.1 ps).
- The run on commit ad759a2, at the constraints of this note, is the row of
  Sign-off figures (212.5 ps at WC).

The runs on commits b12923b and d3e30d1 thus stopped in detailed routing for
the machine and not for the design.

mz_icache is laid out whole at 40%. Its twelve tag and data macros set a die
of 207 um. The layout on commit 8594ca6 met every sign-off figure at 2780 ps,
with its worst setup path at WC (165.2 ps) from ``release_ways_i[1]`` through
the way release of the lookup into ``fetch_rsp_o[15]``. The row of Sign-off
figures is the layout on commit ae52184 at the constraints of this note
(167.9 ps).

mz_fetch
~~~~~~~~

The reduced unit (8 BTB entries) is laid out on commit cdbedf3 at 40%, with
the port clock reference, and meets every sign-off figure (Sign-off figures,
above). After the clock tree (sinks from 297.6 to 332.7 ps at WC) the port
delays refer to a sink at 316.2 ps. Detailed routing ran on eight threads and
peaked at 15.8 GB. The worst setup path at WC (34.5 ps) runs from
``f1_addr_q[17]`` into ``u_loop_buffer.present_q[9]``. Loop set-ups pass
through a landed register in mz_loop_predict (Loop state path of mz_fetch),
which gave the paths into the loop state 150.3 ps more at synthesis (``make
synth UNIT=mz_fetch PNR_SIZE=reduced``) than in the earlier layout of commit
41b5404, whose worst path at WC (10.7 ps at 2780 ps) ran from
``itcm_rsp_i[67]`` through the F2 predecode into ``u_loop_predict.start_o[29]``.

mz_btb was laid out alone at full size (64 entries) on commit 8594ca6
(``make pnr UNIT=mz_btb``), at 40% on a die of 122 um. The run has 43,148
cells after layout and 45,938 after the synthesis step of the flow, and it
routed every net (43,090). It meets hold at both corners (50.7 ps at WC,
47.4 ps at BC), recovery (1,651.0 ps) and removal (50.7 ps), and setup at BC
by 503.2 ps. It misses setup at WC by 38.0 ps (TNS -225.4 ps) on the path
from ``lookup_word_addr_i[2]`` through the lookup to ``target_o[2]``.

The failing paths run from an input port to an output port, so they hold the
lookup between the two 834 ps port budgets, 1,112 ps in all. In mz_fetch the
lookup starts at the F1 address register and ends in the next-address
select, and the reduced mz_fetch, which keeps the same lookup at 8 entries,
meets.

The failing path of that run spends 1,150 ps between the two budgets, read
from the path report of the flow's final step:

==============================================  =========
Stage                                           Time (ps)
==============================================  =========
Input buffer and fanout of the set index        170
Set read mux of the tag bits                    335
Tag compare and hit                             308
Buffers on the hit                              88
Way and block select into ``target_o``          211
Output buffer                                   38
==============================================  =========

About 108 ps of it is wire, and 264 ps sits in seven buffers. The flow put
``lookup_word_addr_i`` on the right edge of the die and ``target_o`` on the
left, 121 um apart. The set index was the slowest input because the set mux
stood ahead of the tag compare.

For a second run the lookup has been restructured. Every entry now compares
its own tag with the lookup tag and checks its own offset and counter, and
each set picks its way from those results. The set index only drives a
one-hot decode, and an AND-OR over the 32 sets gives the target, offset, call
and return bits. The next block of every set but the last has the lookup tag,
so the next-block lookup reuses the same compares and only set 0 compares
with the incremented tag. The entries and their encoding are unchanged. A
Yosys equivalence check of the new mz_btb against that of commit a96dc4d
(``equiv_make``, ``equiv_simple -seq 2`` and ``equiv_induct -seq 2`` in a
scratch script) proved all 4,533 outputs and register inputs equal, so no
prediction changes. The same check at 8 entries, the size of the reduced
mz_fetch, proved all 1,137. The lockstep tests ``fir64``, ``straight``,
``loop_cost`` and ``random`` at seeds 1 and 2, ``branch_cost`` and
``call_return`` took the same cycle counts as before, and ``make test-fetch``
passes.

``make synth UNIT=mz_btb`` gives, before and after the change:

=====================================  =======  =======
Figure                                 a96dc4d  608ff31
=====================================  =======  =======
Cells                                  45,938   42,240
Area (um2)                             5,522.8  5,292.2
Worst in-to-out slack (ps)             182.5    296.0
Logic depth of that path               21       17
From ``lookup_word_addr_i[2]`` (ps)    182.5    523.7
From ``lookup_word_addr_i[7]`` (ps)    355.1    296.0
=====================================  =======  =======

The slowest input is now the lowest tag bit, which fans out to 66 compares.
The last two rows come from the timing script of that step (``syn/sta.tcl``)
run again on the same netlists with
``MZ_PORTS="lookup_word_addr_i[2] lookup_word_addr_i[7]"``. The first run
lost 220 ps between synthesis and layout on its worst path, so the second is
expected to meet by about 75 ps if the loss is the same. The old path
crossed the array twice, to gather the tag bits of the set and then the
target bits under the hit. The new one crosses it once, but it carries every
tag bit to all 64 entries, so its loss can differ. The second layout (commit
4e9eb47) missed by 11.4 ps (Sign-off figures), so placement and wires took
about 307 ps from this path rather than 220 ps.

We left the pins to the flow. The lookup reaches entries all over the die and
gathers their results, so putting the input and output pins side by side on
one edge would not shorten the average trip and would lengthen the one to the
far corner.

mz_lsu
~~~~~~

The unit is laid out at 30% utilization with a placement density of 0.50
(Die and placement, above) on commit cdbedf3 and meets every sign-off figure
(Sign-off figures, above). After the clock tree (sinks from 322.2 to
352.4 ps at WC) the port delays refer to a sink at 333.7 ps, and the repair
after global routing left 30.3 ps of setup slack at WC with estimated
parasitics. Detailed routing ran on eight threads, peaked at 16.1 GB and
ended after six passes without a violation.

Two earlier runs of ``make pnr UNIT=mz_lsu`` at 40% (a die of 113 um), timed
at 2780 ps with a minimum output delay of +50 ps, did not finish:

* The first (commit 8e01a0d) stopped in the hold repair after clock tree
  synthesis, at the buffer limit of the resizer (Port clock, above).
* The second (commit d3e30d1, with the port clock reference) needed no repair
  after the clock tree (sinks from 286.6 to 324.9 ps at WC). Global routing
  had no overflow and used 22.4% of the tracks. Its repair took the worst
  setup slack at WC from -70.7 ps to 0.9 ps (``op_i[275]`` to ``ex2_q[294]``),
  with 22.1 ps of hold slack and 40.9 ps of removal slack, with estimated
  parasitics. Detailed routing ran on four threads in about 12 GB:

  =====  ==========  =======
  Pass   Violations  Minutes
  =====  ==========  =======
  1      13,877      26
  2      2,508       33
  3      2,044       25
  =====  ==========  =======

  The passes had stopped converging, and we stopped the run in the fourth
  pass. Most of the violations were shorts and spacing faults on M2 and M4.

The 0.9 ps after global routing is the path of the AG number. ``op_i[s].ag``
fans out through a tree of buffers (one of them drives 46 loads) before the
address add and the request logic. With the port clock reference the input
arrives at 1,103 ps, 834 ps after the clock reaches the reference pin. The AG
number has since been taken off the ``op_i`` paths (Results), and the run
on commit cdbedf3 is on that RTL.

Reduced runs
~~~~~~~~~~~~

A unit past about 40,000 cells cannot be laid out on this machine beside
other work, because a 60,000-cell run needs about 18 GB of the 24 GB. Such a
unit is built smaller from the configuration struct with ``make pnr
UNIT=<unit> PNR_SIZE=reduced``, and ``make synth`` takes the same variable to
check the size. ``syn/config.mk`` then passes
``Cfg=mz_pkg::mz_layout_cfg(<btb_entries>, <dcache_bytes>)`` to the top
parameter, which is the default struct with those two fields replaced. A
reduced run stands for the full unit only on the paths that the smaller field
leaves unchanged, so each unit below names the paths that keep their full
length.

A unit that is still too large can also be cut at sub-module instances, which
``MZ_CUT_INSTANCES`` in ``syn/config.mk`` names. ``syn/cut.tcl`` then removes
them during synthesis and makes their pins ports of the unit, with the usual
port delays, and the removed sub-modules are laid out alone.

The size figures come from ``make synth UNIT=<unit> PNR_SIZE=reduced``, or
``make synth UNIT=<unit>`` for a sub-module laid out alone, on commit 0501e17
for mz_fetch, on commit 689f874 for mz_dcache_wb and on commit c67abeb for
the other two D-cache runs.

==============  ==========================  ======  =====  ==========  ========================
Unit            Reduced to                  Cells   Flops  Slack (ps)  Full size
==============  ==========================  ======  =====  ==========  ========================
mz_fetch        8 BTB entries               47,295  3,154  506.8       86,558 cells, 64 entries
mz_dcache       8 KB, without u_mshr, u_wb  31,352  3,276  247.0       51,380 cells, 16 KB
mz_dcache_mshr  not reduced, alone          27,696  2,482  562.7       the same
mz_dcache_wb    not reduced, alone          5,935   1,089  912.9       the same
==============  ==========================  ======  =====  ==========  ========================

* **mz_fetch.** The BTB holds 4,064 of the 6,678 flops of the unit. With 8
  entries (four sets of two ways) every path outside mz_btb keeps its full
  length. These are the loop predictor with its back-edge path, the F2
  predecode from ``itcm_rsp_i``, the return stack, the loop buffers, the
  queue, the aligner and the MPU check. The BTB lookup and training paths lose
  three levels of set select and write decode, so mz_btb is laid out alone at
  full size as well (28,548 cells at synthesis), where those paths keep their
  length up to the port budgets. The reduced unit must still run alone. Both
  layouts are given under mz_fetch above.
* **mz_dcache.** The D-cache is cut at u_mshr and u_wb and laid out in three
  runs (D-cache cut, below).
* **mz_exu and mz_issue.** The struct has no field that shrinks them, and
  their worst paths cross sub-module boundaries. In mz_exu they run from the
  EX1 select copies and the EX1 operand registers through mz_alu and the
  bypass of mz_exu_operand back into the EX1 operand registers, and from the
  EX1 operand register into the first partial-product register of a DMAC. In
  mz_issue the worst path runs from ``mem_res_i`` through mz_commit to
  ``redirect_o.loop``. Runs of mz_alu, mz_dmac, mz_exu_operand, mz_decode,
  mz_scoreboard, mz_regfile and mz_commit alone would end those paths at port
  budgets. Both units are therefore laid out whole, each alone beside the
  flat synthesis of the top, on six threads (68 and 77 minutes, 18.4 and
  19.1 GB at the peak of detailed routing).
* **mz_dma.** Its channel count is the struct field ``dma_channels``
  (``mz_pkg::MzDmaLayoutCfg`` has 2 channels). The burst buffer does not
  shrink with the channel count. In ``make synth UNIT=mz_dma`` 2 channels
  still give 48,888 cells, and 2 channels with the buffer parameter
  ``BufSlots`` at 2 give 28,759 cells (DMA note, Channel count).
  ``PNR_SIZE=reduced`` takes the second form. It keeps the descriptor walk,
  address and burst logic of one channel and the AXI side at full length,
  and shortens the channel arbiters and the slot select of the buffer. The
  reduced unit meets every sign-off figure on commit ae52184 (33,210 cells,
  612.6 ps of setup slack at WC). In its first layout (29,080 cells, 675.9 ps)
  the worst setup path was the channel register read from ``creg_req_i`` to
  ``creg_rsp_o``, whose read mux has two inputs there and eight in the full
  unit.

D-cache cut
^^^^^^^^^^^

No struct field brings the D-cache into one run. 8 KB is the smallest size
the RAM wrapper maps (one macro of 256 rows per way and column). It halves
the tag array, which holds 4,864 bits in flops at full size for the reason
given in the D-cache note (Organization). The whole unit at 8 KB still has
68,294 cells, 6,847 flops and 44.0 ps of slack (``make synth UNIT=mz_dcache
PNR_SIZE=reduced MZ_CUT_INSTANCES=``, where the empty list turns the cut off).
A hierarchical synthesis at 8 KB (``SYNTH_HIERARCHICAL=1
SYNTH_MINIMUM_KEEP_SIZE=10 make synth UNIT=mz_dcache PNR_SIZE=reduced
MZ_CUT_INSTANCES=``, 68,732 cells) gives the cells of each module in its
``synth_stat.txt``:

================  ======  =====
Module            Cells   Flops
================  ======  =====
mz_dcache itself  33,612  3,124
mz_dcache_mshr    28,070  2,480
mz_dcache_wb      5,934   1,089
mz_dcache_regs    1,108   152
================  ======  =====

The RTL is written for two ways. Two MSHRs in place of four would need a new
configuration in mz_pkg and, by our estimate, remove about half of the MSHR
cells, which leaves about 54,000. With ``PNR_SIZE=reduced`` we therefore cut
the unit at u_mshr and u_wb, and the D-cache is laid out in three runs:

- ``make pnr UNIT=mz_dcache PNR_SIZE=reduced``, the 8 KB unit without its
  MSHRs and write-back buffer, with mz_dcache_regs and the eight RAM macros
- ``make pnr UNIT=mz_dcache_mshr``, the MSHRs at full size
- ``make pnr UNIT=mz_dcache_wb``, the write-back buffer at full size

Scaled from the 60,000-cell figure above, each of the two large runs needs
about 9 GB. The cut unit has 2,415 port bits, more than mz_host, so it may
need the lower utilization and density that mz_host took.

Every path inside one run keeps its full length:

==============  ==============================================================
Run             Paths at full length
==============  ==============================================================
cut unit        the EX1 load grant, the tag compare of both EX2 lookups and of
                the store port, the store grant of a hit (``store_req_i`` to
                ``store_gnt_o``), the data array muxes, the read-modify-write,
                the tag, valid, dirty and LRU updates, the walk and the
                registers
mz_dcache_mshr  the allocation with its join compares and victim choice, the
                store grant, the line buffers and their forwarding, the AR and
                R channels and the replay wait
mz_dcache_wb    the capture, the AW and W sender and the B response
==============  ==============================================================

At 8 KB the set select of the cut unit is one level shorter, the walk
counters are one bit narrower, and each RAM column is one macro in place of
two, which drops the 2:1 mux on its read data.

The store grant of a hit has set the slack of the cut unit:

- On commit 689f874 it was the worst path of the cut unit, with 173.5 ps at
  8 KB and 94.0 ps at 16 KB (``make synth UNIT=mz_dcache PNR_SIZE=reduced
  "VERILOG_TOP_PARAMS=Cfg mz_pkg::MzDefaultCfg"``), and the whole unit at 8 KB
  had only 44.0 ps from ``store_req_i[79]`` to ``store_gnt_o``. The tag hit of
  the store fed the grant through the buffer tree of the array enables, and
  the grant of the MSHRs ran through the allocation of the EX2 loads. Both
  have been changed (D-cache note, Stores and Timing).
- On commit c67abeb the cut unit at 8 KB has 387.3 ps from ``store_req_i[78]``
  to ``store_gnt_o`` (the timing step of the same run with
  ``MZ_PORTS="store_req_i store_gnt_o"``). Its worst path now starts at
  ``u_mshr_ready_set_o[0]`` and ends at ``load_rsp_o[135]`` (247.0 ps) or
  ``store_gnt_o`` (251.0 ps), through the install start that refuses loads
  and stores. ``ready_set_o`` leaves the MSHRs at 555.9 ps on commit c67abeb,
  so that path starts 278 ps later in the cut unit than in the unit and is
  short of the 278 ps margin only in the cut run. The cut unit at 16 KB and
  the whole unit have not been synthesized again.
- With the hit store rule (D-cache note, Stores, and design review R-18) the
  cut unit at 8 KB gives 30,808 cells, 3,282 flops and 347.4 ps, and its
  worst path is now ``store_req_i[78]`` to ``store_gnt_o`` (``make synth
  UNIT=mz_dcache PNR_SIZE=reduced MZ_PORTS="store_req_i store_gnt_o"``). The
  rule adds flops that only remove load grants, so nothing new lies between
  ``store_req_i`` and ``store_gnt_o``, and the 40 ps between this figure and
  the 387.3 ps above come from the mapping. A first form of the rule, which
  set the flag at the first refusal, gave 222.9 ps on a path that neither
  form touches, which shows the spread of these figures.

In the MSHR run (``make synth UNIT=mz_dcache_mshr``) up to commit 689f874,
the store grant ran through the allocation of the EX2 loads, and
``store_gnt_o`` failed by 10.5 ps from ``lookup_addr_i`` and by 6.9 ps from
``walk_last_i``. The grant is now decided on the registered MSHRs, the store
port, the walk range and the sets of the EX2 lookups, and ``lookup_hit_i`` no
longer reaches it. On commit c67abeb ``store_gnt_o`` has 636.3 ps in the MSHR
run, from ``store_line_i``. With the new grant and the old walk check, a run
left the range compares behind ``walk_clear_o`` at 269.9 ps, so that output
is now registered as well. The worst path of the run is now the forwarding
compare from ``lookup_addr_i`` to ``lookup_row_o`` (562.7 ps).

A path that crosses the cut is timed in two pieces, each against the 834 ps
port delay at the cut, so neither run signs it off. ``make synth`` with
``MZ_PORTS=<patterns>`` adds the worst path from or to each matching port bus
to its report. The arrivals at the pins of u_mshr in the cut unit
(``MZ_PORTS="u_mshr_* u_wb_*"`` at both sizes, commit 689f874) are:

===================  =========  ==========  =================================
Pin of u_mshr        8 KB (ps)  16 KB (ps)  Driven from
===================  =========  ==========  =================================
``lookup_hit_i``     804.8      986.1       tag compare of the EX2 lookups
``lookup_i``         857.4      857.4       ``load_use_i``
``store_hit_i``      1,576.7    1,623.4     tag compare of ``store_req_i``
``set_valid_i``      1,416.2    1,443.4     set select of ``store_req_i``
``install_start_i``  1,604.6    1,692.4     ``ready_set_o`` at its port delay
===================  =========  ==========  =================================

In ``make synth UNIT=mz_dcache_mshr "MZ_PORTS=* set_valid_i[4]
set_valid_i[5]"`` the worst paths from ``store_hit_i`` and from the bits of
``set_valid_i`` that belong to the store end at flops with 1,507.5 ps or more
of slack, so the late arrivals above still leave at least 700 ps.
``ready_set_o`` leaves the MSHRs at 547.7 ps, so the paths that the cut unit
times from it (into the install start, the load grant and the write-back
allocation) start 286 ps later there than in the unit.

At full size ``lookup_hit_i`` arrives 152 ps after the port delay of the
MSHR run. It now ends only at MSHR flops, with 955.2 ps in the MSHR run on
commit c67abeb, so about 800 ps remain at 16 KB.

The cut netlist has the pins of u_mshr and u_wb as ports, so it cannot stand
in for the unit in ``make gls UNIT=mz_dcache``. Of the three runs,
mz_dcache_wb and mz_dcache_mshr meet every sign-off figure on commit ad759a2
(Sign-off figures, above), and the cut unit misses setup at WC in both of its
layouts (Sign-off figures, and the known issues):

- mz_dcache_mshr was first laid out on commit 8594ca6 at 40% (a die of
  96 um). Its worst setup path at WC was the forwarding compare of the
  synthesis run, from ``lookup_addr_i[37]`` to ``lookup_row_o[196]``, which
  placement and wires took from 562.7 ps to 145.2 ps.
- A first run of ``make pnr UNIT=mz_dcache_wb``, on one core, was stopped in
  detailed routing to free memory for mz_lsu. The second (commit 6542f0f)
  met every figure at 2780 ps.

Gate level
----------

``make gls`` runs two checks on the netlist of ``make synth``, with the models
of the three SRAM macros in ``dv/gls``. The Icarus check uses the cell models
of the platform (``platforms/asap7/verilog/stdcell``). The lockstep half uses
them too, but for the flops, which come from ``dv/gls/asap7_seq.v`` (Sign-off
figures). The macro models of the platform OR the write data into the old
word and cannot be used.

* Icarus Verilog starts the netlist from X, holds both resets for eight
  cycles, releases them with all inputs idle, and then checks for 400 cycles
  that each control bit of the outputs is known (AXI valids and readies, APB
  PREADY and PSLVERR, ``ap_irq_o`` and the valid bits of ``trace_o``).
  ``dv/gls/mz_gls_ports.sv`` gives the port widths and the control bits from
  the package types.
* One lockstep test (``GLS_TEST``, ``fir64`` by default) runs with the netlist
  in place of mz_dsp in the Verilator testbench.

``make gls UNIT=<unit>`` runs the lockstep test with the routed netlist of
``make pnr UNIT=<unit>`` in place of that unit inside the RTL top (results
under Layout, Sign-off figures). The netlist keeps the ports of the unit but
not its parameters, so the testbench is built with ``-Wno-PINNOTFOUND``.
The same test and seed then run on the RTL top, and the log of the netlist
run must match the RTL log line for line, apart from the messages of
Verilator itself, because a routed unit must take exactly the cycles of its
RTL.

On the netlist of the flat ``make synth`` of commit 8e01a0d (Top-level runs), the
Icarus check of ``make gls`` passed, and every control bit of the outputs was
known for the 400 cycles after the reset sequence. Icarus compiled the 68 MB
netlist with the cell and macro models in about a minute, and the 400 cycles
took about three minutes. The lockstep half (``fir64``) had not finished its
Verilator build after 52 minutes, all of it in the front end of Verilator
before any C++ of the netlist was compiled, and we stopped it. A whole-top
lockstep run needs a machine to itself for longer than that. Until one is
made, the routed netlists of the units inside the RTL top take its place.

The Icarus check also passed on the netlist of the fifth flat run (commit
a96dc4d). Its lockstep half was stopped in the Verilator build as before.
On the netlist of the seventh flat run (commit ae52184, 2777 ps) the Icarus
check passed again, with every control bit of the outputs known for the 400
cycles after reset, in ``make gls`` on commit ea62e86.
