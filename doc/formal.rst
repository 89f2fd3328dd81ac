Formal verification
===================

The control path of Iola-SDM is proved with SymbiYosys in four jobs, one per
part of the block: the scheduler, the tag path from issue to the fold
output, the post unit and the ingress. Each job wraps the real RTL in a
harness (``dv/formal/iol_*_formal.sv``) whose free inputs are constrained by
what the neighbouring unit guarantees. The datapath is cut, because no
control decision reads a metric or an LLR value, so the proofs say nothing
about numerics. Those are covered by the simulation tests.

Yosys reads only immediate assertions of one expression, so every property
in a harness is written that way with its own auxiliary logic. Each property
also exists as concurrent SVA in a checker that is bound into the design and
runs in the Verilator simulation (see `Checkers in simulation`_).

Running the proofs
------------------

Run ``make formal``. It runs every job under ``build/formal``, prints one
line per task, and fails if any task is not proved, including a task that
ends undecided or runs past its 300 s limit. A job file names its sources
relative to ``dv/formal``, so you must start ``sby`` from there if you run a
job by hand::

   cd dv/formal && sby -f -j 2 --prefix ../../build/formal/post post.sby

.. list-table::
   :header-rows: 1

   * - Job
     - Units
     - Build
     - Tasks and engines
     - Run time
   * - ``sched``
     - iol_sched
     - default
     - ``prove`` (abc pdr), ``cover`` (smtbmc bitwuzla, 24 steps)
     - 13 s
   * - ``order``
     - iol_sched, tag delay, iol_fold
     - default
     - ``prove`` (k-induction, smtbmc bitwuzla, k = 4), ``cover`` (40 steps)
     - 140 s
   * - ``post``
     - iol_post with iol_llr_fifo
     - default
     - ``lemma`` (abc pdr), ``prove`` (k-induction, smtbmc bitwuzla, k = 8),
       ``cover`` (44 steps)
     - 15 s
   * - ``ingress``
     - iol_ingress with iol_skid and iol_prior_gearbox
     - Lanes 2, other fields default
     - ``prove`` (abc pdr), ``progress`` (k-induction, smtbmc bitwuzla,
       k = 14), ``cover`` (16 steps)
     - 142 s

The whole target took 310 s with two tasks in parallel. Every proof is
unbounded. The cover tasks show that the assumptions leave the interesting
cases reachable: a four-pass symbol, a single-pass slot four idle cycles
after a multi-pass symbol, the scheduler out of credits, two beats packed in
one cycle, a full output FIFO, a beat that leaves exactly at its bound, a
frame closed by an empty ``tlast`` beat, a beat split into two groups and an
empty frame.

The ingress is proved at two lanes because at four lanes the proof does not
close within ten minutes. Two lanes with 4096-QAM still split a beat into
one-symbol groups and pack two-symbol groups.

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

The post and ingress bounds below hold while the output has been ready
since reset. The scheduler bound needs only two free credits. For the three
wait bounds the next smaller value fails.

.. list-table::
   :header-rows: 1

   * - Property
     - Job
     - Bound
   * - ``sched_group_taken_in_time``
     - sched
     - An offered group waits at most 7 cycles while at least two credits
       are free.
   * - ``post_beat_out_in_time``
     - post
     - A beat leaves the output at most 6 cycles after the result that
       completes it reaches the post unit.
   * - ``post_queue_short``
     - post
     - The output FIFO holds at most one beat.
   * - ``group_taken_in_time``
     - ingress
     - With symbols held, a group is taken at least every 9 cycles, for
       posterior frames, while the symbol input is always valid, every beat
       carries a symbol or ``tlast``, and the scheduler lets a group wait at
       most 7 cycles.

At most 3 x Lanes symbols are held in the ingress (``symbols_in_flight``),
so under the same premises an accepted symbol reaches the scheduler within
six group handshakes, or 54 cycles, at two lanes. Between the scheduler and
the post unit the pipeline has a fixed latency. A slot reaches the fold
output 16 cycles after it leaves the scheduler, and the last pass of a
multi-pass symbol 20 cycles after it leaves. LLRs of a beat that is not yet
full wait for the next result of their frame. The wait of the scheduler for
returned credits is not bounded by any proof (see `Limits`_).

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
     - sched, order
     - ingress (``group_held``, ``group_size``, ``group_first_flag``,
       ``group_frame_whole``)
   * - Credits returned never exceed the credits held downstream.
     - sched, order
     - post (``post_credit_balance``)
   * - Results arrive in order with 1 to 32 LLRs, 2 credits on a frame's
       last result and 1 otherwise, one profile index per frame, and never
       more credits than the FIFO has room for.
     - post
     - sched (``sched_llr_count``, ``sched_credits``,
       ``sched_credit_balance``) and order (``fold_result_in_order``)
   * - Every profile has a legal constellation for the build.
     - sched, order, ingress
     - iol_regs, which refuses an illegal profile write with PSLVERR
       (register tests)
   * - Input beats on both streams are held until taken.
     - ingress
     - AXI4-Stream rules at the ports
   * - Reset is applied once, at the start.
     - all
     - Nothing. Resets in mid-traffic are covered by simulation only.

The ``post`` job first proves ``post_queue_short`` on its own with abc pdr
and then uses it as an assumption in its k-induction. The ``ingress``
``progress`` task uses the safety properties proved by its ``prove`` task
the same way.

Limits
------

The proofs do not cover the following, which simulation covers instead:

- the LLR values, because the datapath is cut
- a reset after the first cycle
- the ingress at three or four lanes
- progress of iterative frames, whose groups also wait for priors
- a bound on how long the scheduler waits for credits when the output is
  always ready, which needs the credit loop through all units at once

Checkers in simulation
----------------------

The SVA checkers (``dv/formal/iol_*_sva.sv``) are bound into iol_ingress,
iol_sched, iol_post and iol_top by ``dv/formal/iol_formal_bind.sv``. They
assert the same properties and check each assumption as an assertion. In
simulation they compare against queues of every accepted symbol and every
expected beat instead of one followed item, so the auxiliary invariants that place
the followed beat (``post_watch_*``, ``post_out_keep``) and the progress
lemma ``frames_posterior`` have no twin. The testbench build of
``dv/tb/sim.py`` does not include them yet, so ``make test`` does not run
them. To include them, add ``dv/formal/sva.vlt`` and the files listed in
``dv/formal/sva.f`` to the Verilator build of iol_top.

The checkers were run in this way once, outside ``make test``, on all 67
top-level cases of the default build, and every case passed with them. The other shipped builds were only
linted with them. As a check that they can fail, the
scheduler gap after a multi-pass symbol was shortened from four cycles to
three in a copy of the RTL. The ``order`` job then failed in its base case,
and in simulation ``tags_gap_held`` fired in
``top_table.py::mode_switching``.
