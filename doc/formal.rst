Formal verification
===================

The control path of Iola-SDM is proved with SymbiYosys in five jobs: the
scheduler, the tag path from issue to the fold output, the post unit, the
scheduler's flow against the credits returned behind it, and the ingress.
Each job wraps the real RTL in a harness (``dv/formal/iol_*_formal.sv``)
whose free inputs are constrained by what the neighbouring unit guarantees.
No control decision reads a metric, a prior or an LLR value, so the
datapath is cut: symbol and prior payloads are tied to zero and the fold
sees zero metrics. The metric units are replaced by the tag delay line that
runs beside them in iol_top. The proofs therefore say nothing about
numerics, which the simulation tests cover.

The harnesses share three small modules in ``dv/formal``:

- iol_formal_reset holds reset in the first cycle only.
- iol_sched_dut wraps iol_sched with the group and credit-return
  assumptions of the sched, order and flow jobs, and cuts the datapath in
  the order and flow jobs.
- iol_credit_window sums the credits of the last cycles for the credit
  bounds of the flow and post jobs.

Yosys reads only immediate assertions of one expression, so every property
in a harness is written that way with its own auxiliary logic. Each property
also exists as concurrent SVA in a checker that ``make test`` binds into the
design (see `Checkers in simulation`_).

Running the proofs
------------------

Run ``make formal``. It starts every job at once, each with
``FORMAL_TASKS`` tasks in parallel (8 by default), prints one line per task
and one per job, and fails if any task does not end in PASS. A task that
ends undecided, fails, crashes or runs past the job's time limit fails the
target. A job file names its sources relative to ``dv/formal``, so you must
start ``sby`` from there if you run a job by hand::

   cd dv/formal && sby -f -j 8 --prefix ../../build/formal/flow flow.sby

Every proof below is unbounded. k-induction tasks give their induction
depth k, and abc pdr needs none.

.. list-table::
   :header-rows: 1

   * - Job
     - Units
     - Build
     - Tasks and engines
   * - ``sched``
     - iol_sched
     - default
     - ``prove`` (abc pdr), ``cover`` (smtbmc bitwuzla, 24 steps)
   * - ``order``
     - iol_sched, tag delay, iol_fold
     - default
     - ``prove`` (k-induction, smtbmc bitwuzla, k = 4), ``cover`` (40 steps)
   * - ``post``
     - iol_post with iol_llr_fifo
     - default
     - ``lemma`` (abc pdr), ``prove`` (k-induction, smtbmc bitwuzla,
       k = 8), ``cover`` (44 steps)
   * - ``flow``
     - iol_sched
     - default
     - ``prove`` (k-induction, smtbmc bitwuzla, k = 16), ``cover`` (40
       steps)
   * - ``ingress``
     - iol_ingress with iol_skid and iol_prior_gearbox
     - Lanes 1 to 4, other fields default
     - five proof tasks per lane count (abc pdr, and k-induction with
       smtbmc bitwuzla at k = 4 for the symbol order), ``cover_l2`` (16
       steps), listed under `Sizes`_

All 30 tasks passed in one run of ``make formal``, which took 242 s with
every job started at once. The machine had 8 cores and was shared with
other builds at a load average of about 6 to 12, so the times below are
upper figures, and on a quiet machine the target takes less.

.. list-table::
   :header-rows: 1

   * - Job
     - Tasks
     - Longest task
     - Job time
   * - ``sched``
     - 2
     - ``prove``, 115 s
     - 116 s
   * - ``order``
     - 2
     - ``cover``, 241 s
     - 242 s
   * - ``post``
     - 3
     - ``prove``, 82 s
     - 83 s
   * - ``flow``
     - 2
     - ``cover``, 91 s
     - 93 s
   * - ``ingress``
     - 21
     - ``frame_l4``, 177 s
     - 178 s

The cover tasks show that the assumptions leave the interesting cases
reachable: a four-pass symbol, a single-pass slot four idle cycles after a
multi-pass symbol, the scheduler out of credits, two beats packed in one
cycle, a full output FIFO, a beat that leaves exactly at its bound, a frame
closed by an empty ``tlast`` beat, a beat split into two groups, an empty
frame, a group refused for lack of credits, and a group whose beat is
completed only by the 31st group after it.

Properties
----------

.. list-table::
   :header-rows: 1

   * - Property
     - Job
     - Meaning
   * - ``sched_one_slot_per_group``, ``sched_seq_consecutive``,
       ``sched_slot_fields``
     - sched
     - Every group taken becomes exactly one slot on the next cycle, with
       the next sequence number and the group's frame, flags and symbols.
   * - ``sched_pass_count``, ``sched_pass_follows``,
       ``sched_pass_preceded``, ``sched_llr_count``
     - sched
     - A symbol of a mode with P passes issues passes 0 to P-1 on
       consecutive cycles with nothing in between, and only its last pass
       carries its LLR count.
   * - ``sched_multi_gap``
     - sched
     - At least four idle cycles separate the last pass of a multi-pass
       symbol from the next single-pass slot.
   * - ``sched_credit_balance``, ``sched_issue_with_credits``
     - sched
     - Free credits plus credits held downstream always equal the output
       FIFO depth of 32, and no slot issues without its credits.
   * - ``fold_result_in_order``, ``fold_symbols_counted``,
       ``fold_paths_apart``
     - order
     - Every issued symbol leaves the fold exactly once, in issue order,
       and the single-pass and multi-pass paths never deliver in one cycle.
   * - ``post_credit_balance``, ``post_fifo_no_overflow``,
       ``post_fifo_no_underflow``
     - post
     - Every credit a result brings is either returned or held by a stage
       or a beat, and the output FIFO never overflows or underflows.
   * - ``post_beat_matches``, ``post_beat_not_invented``,
       ``post_beats_within_credits``
     - post
     - The output beats are exactly those of a reference packer fed with
       the same results: same number, same LLR count (``tkeep``), same
       ``tlast`` and ``tuser``, in order.
   * - ``post_output_held``
     - post
     - A beat on the output stays unchanged until ``tready``.
   * - ``group_symbols_in_order``, ``symbols_not_invented``,
       ``symbols_held``
     - ingress
     - Every valid input lane becomes exactly one symbol of exactly one
       group, in input order.
   * - ``group_single_frame``, ``group_single_beat``,
       ``group_frame_counted``, ``group_first_flag``
     - ingress
     - A group never mixes frames or beats, and every non-empty frame
       produces exactly one group with ``last``, also when the frame ends
       on an empty beat or empty beats occur inside it.
   * - ``group_frame_kept``, ``group_frame_whole``
     - ingress
     - Every group carries the profile, profile index and bank that were
       current when its frame's first beat was accepted, and all groups of
       a frame carry the same binding.
   * - ``group_held``, ``group_size``
     - ingress
     - An offered group stays unchanged until taken and holds one to S
       symbols of its mode.

In the post job the reference packer sees the results at the fold output.
Together with the order job this covers the whole path from issue to the
output beats. In the ingress job the harness makes up the lane payloads:
each valid lane carries its symbol number, its beat number and a stamp of
its frame, and every profile carries the beat number in its ``shift_in``
field. The ingress never reads these fields, so a fault that loses,
duplicates, reorders or rebinds anything shows up as a wrong number.

Progress
--------

Every symbol accepted on ``s_axis_sym`` leaves on ``m_axis_llr`` within a
bound, under these premises:

- ``m_axis_llr_tready`` is held high,
- ``s_axis_sym_tvalid`` is held high and every beat carries a symbol or
  ``tlast``,
- every frame is posterior (no profile has ITERATIVE set).

The input premise is needed because the LLRs of a beat that is not full
wait for the next result of their frame, and because the ingress releases
the group holding a beat's last symbol only when it has seen the next beat.
The bound is put together from the proved bounds below. Each is derived
from the pipeline, and its value is computed in ``iol_formal_pkg`` from the
``iol_pkg`` constants, so a change of ``MetricLatency``, ``MaxStarLatency``
or the fold depth moves every bound with it. The values are those of the
default build.

.. list-table::
   :header-rows: 1

   * - Property
     - Job
     - Bound
     - Default
   * - ``group_offered_in_time``
     - ingress
     - While the ingress holds a symbol, no group is offered for at most
       ``OfferGapMax`` - 1 cycles.
     - 1
   * - ``group_frame_fed``
     - ingress
     - While a frame is open on the scheduler side, the ingress holds a
       symbol of it.
     -
   * - ``post_credits_back_in_time``
     - post
     - Every credit of a result has returned ``PostLatency`` cycles after
       the result reaches the post unit.
     - 6
   * - ``post_beat_out_in_time``
     - post
     - A beat leaves at most ``PostLatency`` cycles after the result that
       completes it reaches the post unit.
     - 6
   * - ``flow_group_taken_in_time``
     - flow
     - An offered group is refused at most ``GroupWaitMax`` - 1 cycles,
       when every credit of a take returns within R cycles.
     - 30
   * - ``flow_beat_filled_in_time``
     - flow
     - The beat holding a group's last LLR is complete at most
       ``FillGroupsMax`` takes after the group.
     - 31

The values follow from the pipeline in this way.

- Result latency R. A group taken in cycle t is a slot in cycle t+1. Its
  last pass is a slot in cycle t+P, where P is the largest pass count of
  the build (4 at the default), and reaches the fold output
  ``MetricLatency`` + ``fold_latency`` cycles later, plus
  ``MultiPassExtra`` for the pass fold when the build has multi-pass modes.
  These delays are fixed by the delay lines that the ``order`` job follows
  stage by stage. The post unit takes five stages to the output register,
  and the second of two beats completed together leaves one cycle later
  through the FIFO (``PostLatency`` = 6). So R = P + ``MetricLatency`` +
  ``fold_latency`` + ``MultiPassExtra`` + ``PostLatency`` = 4 + 6 + 10 + 4 +
  6 = 30. With the post bounds, every credit of a take has returned and
  every beat its result completes has left by cycle t+R. The ``flow`` job
  takes the credit part of this as its assumption.
- Wait for credits, ``GroupWaitMax`` = R + 1. A refused group holds up
  every later group, so no slot issues while it waits. All credits held
  downstream belong to takes before the wait began, so they are back R
  cycles after the youngest of them, and the scheduler sees a returned
  credit one cycle later. The wait for the passes of a multi-pass symbol
  and for the gap behind it ends sooner.
- Offer gap, ``OfferGapMax`` = 2. When a take empties the group register,
  the ingress releases the next group in the same cycle if the head beat
  holds one, and a beat accepted on the port is released from the skid
  buffer in the next cycle.
- Fill groups F. A group can hold a single symbol (a partial beat, or the
  last group of a beat), so a slot carries at least the smallest m of the
  build, which is 1 for the two-point table. A beat holds 32 LLRs, so
  F = 31.

These bounds chain as follows. Each further take of an open frame comes at
most ``OfferGapMax`` - 1 + ``GroupWaitMax`` = R + 2 = 32 cycles after the
previous one. The last LLR of a group therefore leaves at most F x 32 + R =
1022 cycles after its take. At most 3 x Lanes symbols are held in the
ingress (``symbols_in_flight``), so an accepted symbol's group is taken
after at most 3 x Lanes takes, the first within 32 cycles of the handshake.
An accepted symbol therefore leaves within (3 x Lanes + F) x 32 + R cycles,
1406 at the default build. This bound is derived, not measured, and it is
far from tight: the long credit wait only follows a run of one-slot frames,
a run of one-LLR slots fills a beat without any credit wait, and the
longest result path never completes two beats. The chain has
no circular assumption: the ingress bounds need no premise on the
scheduler, the ``flow`` job assumes only the downstream credit return, and
the post bounds need only the ready output.

The scheduler job keeps its own bound (``sched_group_taken_in_time``: an
offered group waits at most 7 cycles while at least two credits are free),
and the post job bounds its FIFO (``post_queue_short``: it holds at most
one beat while the output has been ready since reset).

Sizes
-----

The ingress is the only unit whose control depends on the lane count. The
lane count sets the lane compaction, the number of groups a beat splits
into (up to four one-symbol groups at four lanes), the group sizes S of the
modes and the position of a group in its beat. The other build fields only
change which modes are legal and their S, and the harness takes those from
the same package functions as the RTL. The ingress job therefore proves the
ingress at every lane count a build can have, 1 to 4, with the default
maximum order and table depth. These give S = 1, 2 and 4 (and 3 at three
lanes), so every split of a beat occurs: one group, equal groups, a shorter
last group, and four one-symbol groups.

Every ingress property is proved unbounded at every lane count. Each lane
count has five proof tasks, split by property so that each closes on its
own, and one cover task runs at two lanes.

.. list-table::
   :header-rows: 1

   * - Tasks
     - Frames
     - Properties
     - Engine
   * - ``held_l1`` to ``held_l4``
     - all
     - ``group_held``, ``group_size``
     - abc pdr
   * - ``bind_l1`` to ``bind_l4``
     - all
     - ``group_frame_kept``, ``group_frame_whole``
     - abc pdr
   * - ``order_l1`` to ``order_l4``
     - all
     - ``group_symbols_in_order``, ``symbols_not_invented``,
       ``symbols_in_flight``, ``symbols_held``, ``group_size`` and the
       lemmas below
     - k-induction, smtbmc bitwuzla, k = 4
   * - ``frame_l1`` to ``frame_l4``
     - all
     - ``group_single_frame``, ``group_single_beat``,
       ``group_first_flag``, ``group_frame_counted``, ``frames_in_flight``
     - abc pdr
   * - ``progress_l1`` to ``progress_l4``
     - posterior
     - ``group_offered_in_time``, ``group_frame_fed``
     - abc pdr
   * - ``cover_l2``
     - all
     - the cover points
     - smtbmc bitwuzla, 16 steps

The order tasks close by k-induction because the harness states which
states of the skid buffer and the group register can be reached. These
lemmas are proved in the same induction as the properties they support.

.. list-table::
   :header-rows: 1

   * - Lemma
     - Meaning
   * - ``held_offer_numbered``, ``held_head_numbered``,
       ``held_next_numbered``
     - Every held symbol carries the number that follows the symbols ahead
       of it, in the order group register, rest of the head beat, next beat.
   * - ``skid_count``
     - The skid buffer holds at most two beats and is not ready when full.
   * - ``skid_head_split``, ``skid_next_split``
     - A held beat has at most ``Lanes`` symbols and the S of its frame's
       mode, and it splits into ``last_group`` groups of S and a last group
       of 1 to S symbols. A held empty beat carries ``tlast``.
   * - ``skid_head_step``
     - The position in the head beat is the group index times S, and both
       are zero while the skid buffer is empty.
   * - ``frame_sized``
     - While a frame is open on the input side, its stored S is that of its
       mode.

Without these lemmas, k-induction of the order properties did not close at
depth 8, and abc pdr, with the gearbox cut as below, did not close on them
within the 900 s time limit at three and four lanes.

Every proof task cuts the prior gearbox at its outputs. Its ready flag, its
priors and the prior stream's ``tready`` become free inputs, and the
gearbox drops out of the model. A group of an iterative frame can then be
held back for any number of cycles, or released whenever the rest of the
ingress allows it, whatever the prior stream does. The cut only adds
behaviour and no property reads a prior, so a property proved with the cut
holds with the real gearbox. The cover task keeps the real
gearbox, so its cover points show iterative frames with real prior
alignment. The progress tasks take posterior frames only, in which the
gearbox's ready flag is never read.

Assumptions
-----------

Every assumption of one job is an assertion of another job, except where
the table says otherwise.

.. list-table::
   :header-rows: 1

   * - Assumption
     - Jobs
     - Guaranteed by
   * - An offered group is held until taken, has one to S symbols, and
       its ``first`` flag and frame binding follow the previous group.
     - sched, order, flow
     - ingress (``group_held``, ``group_size``, ``group_first_flag``,
       ``group_frame_whole``)
   * - Credits returned never exceed the credits held downstream.
     - sched, order, flow
     - post (``post_credit_balance``)
   * - Results arrive in order with 1 to 32 LLRs, 2 credits on a frame's
       last result and 1 otherwise, one profile index per frame, and never
       more credits than the FIFO has room for.
     - post
     - sched (``sched_llr_count``, ``sched_credits``,
       ``sched_credit_balance``) and order (``fold_result_in_order``)
   * - Every credit of a take returns within R cycles.
     - flow
     - the fixed delay from issue to the fold output (order) and
       ``post_credits_back_in_time`` (post), while ``m_axis_llr_tready`` is
       held high
   * - The symbol input is always valid with a symbol or ``tlast`` in every
       beat, and frames are posterior.
     - ingress ``progress``
     - Nothing. These are premises of the progress bound.
   * - Every profile has a legal constellation for the build.
     - sched, order, flow, ingress
     - iol_regs, which refuses an illegal profile write with PSLVERR
       (register tests)
   * - Input beats on both streams are held until taken.
     - ingress
     - AXI4-Stream rules at the ports
   * - Reset is applied once, at the start.
     - all
     - Nothing. Resets in mid-traffic are covered by simulation only.

The ``post`` job first proves ``post_queue_short`` on its own with abc pdr
and then uses it as an assumption in its k-induction. Each ingress
``progress`` task assumes every safety property and lemma of its lane
count in the same way. The other ingress tasks prove them on a model with
more behaviour (iterative frames and no premise on the input), so the
assumptions hold in every state the progress task reaches.

Limits
------

The proofs do not cover the following, which simulation covers instead:

- the LLR values, because the datapath is cut
- a reset after the first cycle
- progress of iterative frames, whose groups also wait for priors
- progress while ``m_axis_llr_tready`` is ever low

Checkers in simulation
----------------------

The SVA checkers (``dv/formal/iol_*_sva.sv``) are bound into iol_ingress,
iol_sched, iol_post and iol_top by ``dv/formal/iol_formal_bind.sv``, and
``dv/tb/sim.py`` compiles the files listed in ``dv/formal/sva.f`` into every
top-level Verilator build, so ``make test``, ``make coverage`` and the
mutant runs check them. They assert the same properties and check each
assumption as an assertion. In simulation they compare against queues of
every accepted symbol, every taken group and every expected beat instead of
one followed item, so the auxiliary invariants that place the followed item
(``post_watch_*``, ``post_out_keep``, ``held_*_numbered``), the lemmas of
the ingress proof (``skid_*``, ``frame_sized``), the lemmas of
the flow proof (``flow_credit_balance``, ``flow_wait_window_clear``,
``flow_fill_counted``) and the progress lemma ``frames_posterior`` have no
twin. A progress twin checks its bound only while the premises of its proof
have held since reset or since the unit was last idle, which leaves the
unit's control registers as reset leaves them. The flow checker also checks
two bounds that are put together from several jobs rather than proved by one
(``flow_llrs_out_in_time``, R after the take that completes a group's beat,
and ``flow_group_out_in_time``, F x 32 + R after its own take).

With the checkers compiled in, the 23 top-level cases selected by
``python3 -m pytest -v dv/tests/test_top.py -k "top_square_4096 or
top_table or top_priors or top_reset"`` all passed on the real RTL (43
minutes with the Verilator build, on the shared machine). The rest of
``make test``, ``make coverage`` and the other builds were not run with the
checkers as part of this change.

Planted violations
~~~~~~~~~~~~~~~~~~

``python3 dv/formal/plant_twins.py`` shows that every twin can fire. It
copies ``rtl/`` and ``dv/`` into ``build/twin_plants``, plants a violation
in every twin of the copy, and runs six top-level tests there. These are
deliberate test bugs in a copy, never a switch in the product. A planted
twin reports its first failure and the run goes on, so one run shows them
all. The script fails if any twin does not fire. A safety twin is planted by
forcing its consequent false, which fires at the first cycle its
antecedent holds, or by negating a check without an antecedent. A progress
twin holds vacuously outside its premises, so its plant lowers its bound
instead, which fires only when a test meets the premises.

The last run planted 58 twins, and each fired in the test named below, the
first of the six to reach it. A negated check fires in the first cycle
after reset, so its row shows only that the twin is compiled in and
evaluated.

.. list-table::
   :header-rows: 1

   * - Checker
     - Twins
     - Planted fault
     - Test that fired them
   * - iol_ingress_sva
     - ``group_offered_in_time``
     - bound lowered to 1
     - ``tests/top_square.py::square_4096qam``
   * - iol_ingress_sva
     - ``frames_in_flight``, ``symbols_held``, ``symbols_in_flight``
     - check negated
     - ``tests/top_square.py::square_4096qam``
   * - iol_ingress_sva
     - ``group_first_flag``, ``group_frame_fed``, ``group_frame_kept``,
       ``group_last_flag``, ``group_single_beat``, ``group_single_frame``,
       ``group_size``, ``group_symbols_in_order``
     - consequent forced false
     - ``tests/top_square.py::square_4096qam``
   * - iol_ingress_sva
     - ``group_held``
     - consequent forced false
     - ``tests/top_table.py::multipass_backpressure``
   * - iol_sched_sva
     - ``sched_group_taken_in_time``
     - bound lowered to 1
     - ``tests/top_table.py::multipass_backpressure``
   * - iol_sched_sva
     - ``credits_returned_held``, ``sched_credit_balance``,
       ``sched_seq_counted``
     - check negated
     - ``tests/top_square.py::square_4096qam``
   * - iol_sched_sva
     - ``group_first_flag``, ``group_frame_whole``, ``group_size``,
       ``sched_credits``, ``sched_issue_with_credits``, ``sched_llr_count``,
       ``sched_multi_gap``, ``sched_one_slot_per_group``,
       ``sched_pass_count``, ``sched_seq_consecutive``,
       ``sched_slot_fields``, ``sched_slot_from_issue``
     - consequent forced false
     - ``tests/top_square.py::square_4096qam``
   * - iol_sched_sva
     - ``group_held``, ``sched_pass_follows``, ``sched_pass_preceded``
     - consequent forced false
     - ``tests/top_table.py::multipass_backpressure``
   * - iol_order_sva
     - ``fold_paths_apart``, ``fold_symbols_counted``, ``tags_consistent``,
       ``tags_gap_held``, ``tags_not_overtaken``, ``tags_numbered``
     - check negated
     - ``tests/top_square.py::square_4096qam``
   * - iol_order_sva
     - ``fold_result_final``, ``fold_result_in_order``
     - consequent forced false
     - ``tests/top_square.py::square_4096qam``
   * - iol_post_sva
     - ``post_beats_in_stages``, ``post_beats_queued``,
       ``post_beats_within_credits``, ``post_credit_balance``,
       ``post_fifo_no_overflow``, ``post_fill_agrees``,
       ``post_order_flag_clear``
     - check negated
     - ``tests/top_square.py::square_4096qam``
   * - iol_post_sva
     - ``post_beat_matches``, ``post_beat_not_invented``,
       ``post_credits_back_in_time``, ``post_fifo_no_underflow``,
       ``post_output_held``, ``post_queue_short``
     - consequent forced false
     - ``tests/top_square.py::square_4096qam``
   * - iol_post_sva
     - ``post_beat_out_in_time``
     - consequent forced false
     - ``tests/top_table.py::mode_switching``
   * - iol_flow_sva
     - ``flow_beat_filled_in_time``, ``flow_group_out_in_time``,
       ``flow_llrs_out_in_time``
     - bound lowered to 0
     - ``tests/top_table.py::mode_switching``
   * - iol_flow_sva
     - ``flow_group_taken_in_time``
     - bound lowered to 1
     - ``tests/top_table.py::mode_switching``
