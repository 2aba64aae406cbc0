MAC array
=========

The MAC array (``rtl/mac``, top ``ri_mac_top``) multiplies the weight of every slot by
the activation of every pixel lane: ``NUM_SLOTS x NUM_LANES`` cells (32 x 16 on
Vision-inference, 4 x 4 on Sensor-hub). It has no handshake and never stalls: operands
presented in cycle ``t`` leave as products in cycle ``t + MAC_LAT`` (``MAC_LAT`` = 3),
aligned with the row tags the bitmap scheduler delays for the accumulator.

================ ==============================================================
module           function
================ ==============================================================
``ri_mac_top``   valid pipeline, per-slot weight registers, cell array
``ri_mac_cell``  one cell: activation register, 8 x 8 multiply, product registers
================ ==============================================================

Numerics
--------

INT8: signed 8 x 8 bits, exact 16-bit product, sign-extended into the 32-bit product
field (the reduction network adds products modulo 2^32). Only bits ``[7:0]`` of the
16-bit weight input are used. A product is poisoned when its weight or its activation
is: ``o_prod_poison[s][p] = i_wpoison[s] | i_act_poison[s][p]`` for a valid slot.

Pipeline
--------

============= =========================================================================
stage         registers (loaded only for a valid slot, ``i_valid & i_slot_valid[s]``)
============= =========================================================================
input ``t``   ``i_valid``, ``i_slot_valid``, ``i_wt``, ``i_wpoison`` from the scheduler's
              delay line, ``i_act``, ``i_act_poison`` from the window select stage
1 (``t+1``)   weight and weight poison per slot (shared by the slot's lanes),
              activation and activation poison per cell
2 (``t+2``)   16-bit product and its poison per cell (the multiply is the only logic)
3 (``t+3``)   output register per cell; ``o_prod`` is the sign-extended register ANDed
              with the stage-3 slot valid bit, ``o_valid`` the stage-3 valid bit
============= =========================================================================

The valid bits (``i_valid`` and the slot valid bits, three stages each) are reset; the
operand and product registers are datapath registers without reset, each with its
slot's valid bit as enable. An 8 x 8 multiply fits well within one stage at 400 MHz;
the third stage makes the reduction network start from a register.

Operand gating
--------------

An empty slot (``i_slot_valid[s]`` low, or ``i_valid`` low) loads none of its registers
in any stage, so its multipliers see no toggling inputs, and its products are forced to
zero and unpoisoned at the output. A marker group (no valid slot) passes as ``o_valid``
with all products zero.

BF16
----

Not implemented in this release (the command processor rejects BF16 commands; an
assertion checks ``i_dtype == DT_INT8`` for every valid input). The planned addition
keeps this port list: four cells of one slot quad form one BF16 MAC, the 16-bit weight
input carries the BF16 weight, and the three stages hold the significand multiply,
exponent handling and the first quad adds.

Assertions
----------

* ``i_valid`` in cycle ``t`` gives ``o_valid`` in ``t + 3``, and no ``o_valid`` without it;
* slot valid bits are set only with ``i_valid``;
* ``i_dtype`` is INT8 whenever ``i_valid``;
* an empty slot gives zero, unpoisoned products in every lane.

Synthesis estimate
------------------

A logic-only estimate of the Sensor-hub array (Yosys with ABC mapping to the ASAP7 RVT
slow-corner libraries, OpenSTA at 2.5 ns, ideal clock, no wire load, no placement):
7,597 cells, worst register-to-register path 0.91 ns (the 8 x 8 multiply between stage
1 and stage 2). The Vision-inference array has the same cell and stage structure 32
times over; its mapping with the speed-oriented ABC script did not finish within 15
minutes and was not repeated.

Verification
------------

The unit is verified at the top level by the system testbench. During design a private
smoke test (not part of the repository) compared 400 cycles of random operands, slot
valid patterns and poison against a behavioural model on both configurations and
checked that the weight register of an empty slot does not change.
