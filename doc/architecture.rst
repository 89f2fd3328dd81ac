Architecture
============

Iola-SDM is a fixed-latency pipeline that never stalls. Flow control
happens in two places only. The ingress holds the input streams, and the
scheduler issues work only when the output buffer has room for its result.
Ordering is therefore structural, and every result carries an order tag
that the post unit checks.

.. code-block:: text

   s_axis_sym ---+                        +--> iol_axis  (level slices) ---+
                 +--> iol_ingress --> iol_sched                            +--> iol_fold --> iol_post --> m_axis_llr
   s_axis_prior -+        ^              |  +--> iol_point (point units) --+                    |
                          |              |            ^ table read port                         |
   apb <------------> iol_regs <---------+------------+            credits <--------------------+

Units
-----

.. list-table::
   :header-rows: 1

   * - Unit
     - Function
   * - ``iol_ingress``
     - Skid buffers on both input streams, lane packing into groups of at
       most S symbols of one beat, profile and bank binding on a frame's
       first beat, the hold of a beat's last group until the frame's next
       non-empty or ``tlast`` beat, and the prior gearbox.
   * - ``iol_sched``
     - One slot per cycle, output credits, multi-pass sequencing and the
       order tag.
   * - ``iol_axis``
     - The level slices of square QAM (``iol_slice``), each with a
       16 x 22 and a 20 x 30 multiply, the routing of z and w to them, and
       the per-axis prior sums.
   * - ``iol_point``
     - The point units of table constellations (``iol_point_unit``), each
       with two 16 x 22 multiplies and one 20 x 30 multiply, the routing of
       z and w to them, and their prior sums.
   * - ``iol_fold``
     - The shared max* tree with its even and odd class trees, and the
       accumulation of multi-pass symbols.
   * - ``iol_post``
     - L and E, scaling, rounding, saturation, packing into beats of 32
       LLRs, the output FIFO and the credit return.
   * - ``iol_regs``
     - The APB slave, profiles, status, counters and the two table banks
       with their read port.

At the default build there are 128 level slices and 64 point units. Both
counts follow from the build parameters so that each build reaches its
rates and no more. Slices = 2 min(Lanes sqrt(Mmax), 64) and
Points = min(Lanes min(TableDepth, 64), 64).

Slots
-----

A slot holds the symbols issued in one cycle, all of one frame, and a tag.
Square symbol s of a slot puts its I axis on slices 2sL to 2sL + L - 1 and
its Q axis on the next L, with slice 2sL + g holding the level whose Gray
label is g. Table symbol s uses point units sM to sM + M - 1, with unit
sM + i holding point i. Leaves are thus ordered by label in both paths,
and one fold serves both. The tag carries the frame's profile and bank,
the group height, the symbol count, the pass fields, the frame's first and
last flags, the LLR count, the reserved credits, the order tag and the 32
prior codes of the slot.

A table symbol of 128 or 256 points is issued as two or four passes on
consecutive cycles. Pass p puts points 64p to 64p + 63 on the 64 point
units. The fold keeps each pass's root and local class sums, aligns the
passes of one symbol, and folds them in two more max* levels.

Latency
-------

Latency is counted from the ``s_axis_sym`` handshake of a one-symbol frame
to the ``m_axis_llr`` handshake of its beat, with the block idle and the
output ready.

.. list-table::
   :header-rows: 1

   * - Stage
     - Unit
     - Cycles
   * - Skid buffer, lane packing, priors
     - ``iol_ingress``
     - 2
   * - Issue
     - ``iol_sched``
     - 1
   * - Table read (in parallel with the first metric stage)
     - ``iol_regs``
     - 0
   * - Level or point metric, two two-stage multiplies and the prior sum
     - ``iol_axis``, ``iol_point``
     - 6
   * - Five max* levels of two stages
     - ``iol_fold``
     - 10
   * - L and E, scale and round, saturate, pack
     - ``iol_post``
     - 4
   * - FIFO bypass to the output register
     - ``iol_post``
     - 1
   * - Single-pass total
     -
     - 24
   * - Multi-pass accumulation (after the final pass)
     - ``iol_fold``
     - +4

The fold depth is 2(H - 1) cycles for the largest group height H of the
build, so smaller builds have a shorter pipeline.

The six metric cycles are split as follows. Every slice and every point
unit is one module with the same parameters, so that synthesis and layout
see one repeated element. The level constants of a slice enter as ports
that ``iol_axis`` ties to constants. Each keeps its own copy of the decoded height,
because a shared copy would fan out to every operand select of 128 slices.

.. list-table::
   :header-rows: 1

   * - Cycle
     - Level slice (``iol_slice``)
     - Point unit (``iol_point_unit``)
   * - 1
     - Select z by height
     - Register the lane z and w (shared by the units)
   * - 2
     - Partial products of z and the level constant
     - Select z by height, partial products of z_I a_I and z_Q a_Q,
       negate the entry's norm
   * - 3
     - Sum with the negated norm, which gives the bracket
     - Sum both products, the in-phase one with the negated norm
   * - 4
     - Partial products of w and the bracket
     - Add the two sums into the bracket
   * - 5
     - Sum
     - Partial products of w and the bracket
   * - 6
     - Add the prior sum
     - Sum with the prior sum

A max* cell has two stages. The first forms x - y and y - x in parallel
and selects the larger input. The second forms the interpolated correction
and adds it. Each is about one 30-bit add.

Credits and ordering
--------------------

The output FIFO holds 32 beats. The scheduler starts with 32 credits and
takes one before a single-pass slot or the first pass of a multi-pass
symbol, or two for a frame's last slot, because that slot can complete one
beat and flush another. The post unit returns the credits that a result
did not use when it packs the result, and one credit for each beat that
leaves on ``m_axis_llr``. The sum of the scheduler's credits, the credits
reserved in flight and the beats held in the post unit is always 32, so
the FIFO never overflows and the pipeline never needs to stall.

A single-pass slot issued right after the final pass of a multi-pass
symbol would reach the post unit four cycles earlier than that symbol's
result. The scheduler therefore leaves four idle cycles after a multi-pass
frame before the next single-pass slot. Every result carries a sequence
number, and the post unit sets ORDER_ERROR if one arrives out of order.

Frame binding and banks
-----------------------

A frame binds its profile and the active table bank when its first beat is
accepted. The ingress reports each binding, and each empty frame that it
drops, to the register unit, which counts the frames in flight per bank.
The count falls when the frame's last slot has read the table. A bank with
a non-zero count is busy, and a swap stays pending until the old bank is
free.
