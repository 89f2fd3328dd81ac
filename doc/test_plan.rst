Test plan
=========

Iola-SDM is verified at its ports. The cocotb tests drive ``iol_top``
through the symbol, prior and APB interfaces, with random backpressure on
all three streams, and a scoreboard compares every LLR beat with the
bit-exact model ``iol_model``. Expected values always come from the model,
never from the design. The fold, the deepest unit, also has a testbench of
its own in ``dv/fold``. Seeds are fixed, and the RTL assertions are on in
every run.

Tests are named ``file::test`` under ``dv/``. The top-level suite runs on
the default build, and the cases of ``tests/test_builds.py`` repeat the
build-dependent tests on the builds ``l1-q6-t16-w4`` and ``l3-q10-t64-w5``
(lanes, maximum square order, table depth and LLR width), which together
with the default reach both ends of every build range.

Running the checks
------------------

.. list-table::
   :header-rows: 1

   * - Command
     - What it runs
   * - ``make test``
     - the model checks, the fold testbench and the top-level suite
   * - ``make coverage``
     - the fold testbench and the top-level suite on coverage builds, then
       the coverage report and the cover points below
   * - ``make test-coverage``
     - everything that ``make test`` runs, once, on coverage builds, then the
       coverage report (``make ci`` uses this run for both verdicts)

Features and their tests
------------------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Feature
     - Tests
   * - Square QPSK to 4096-QAM at every lane count, with full, partial and
       mixed ``tkeep`` beats
     - ``tests/top_square.py`` (one test per order),
       ``tests/top_builds.py::every_mode``
   * - Table constellations of 2 to 256 points, with two and four passes
       for 128 and 256 points
     - ``tests/top_table.py::table_8psk`` to ``table_256apsk``,
       ``tests/top_table.py::bpsk_closed_form``,
       ``tests/top_builds.py::every_mode``
   * - Priors, posterior and extrinsic output, chosen per frame
     - ``tests/top_priors.py::priors_order_2`` to ``priors_order_12``,
       ``tests/top_formats.py::prior_scaling``
   * - max-log selected per frame
     - ``tests/top_directed.py::qpsk_closed_form``,
       ``tests/top_table.py::bpsk_closed_form``,
       ``tests/top_formats.py::format_options``
   * - Output LSB weight from 1/8 to 2, rounding, symmetric saturation and
       LLR widths from 4 to 8
     - ``tests/top_formats.py::format_options``,
       ``tests/top_formats.py::partial_beats``, the builds of
       ``tests/test_builds.py``
   * - Frame rules: ``tlast``, profile index from the first beat's
       ``tuser``, empty beats, empty ``tlast`` beats and frames with no
       symbol
     - ``tests/top_frames.py::empty_last_beats``,
       ``tests/top_frames.py::empty_tail_sequence``,
       ``tests/top_frames.py::empty_frames``
   * - Prior frame rules: late, short and long prior frames, an empty
       ``tlast`` beat after the last prior, empty iterative frames
     - ``tests/top_priors.py::prior_frame_shapes``,
       ``tests/top_priors.py::empty_iterative_frames``,
       ``tests/top_cover_corners.py::late_prior_tails``
   * - LLR stream packing: beats of 1 to 32 LLRs, ``tkeep``, zero padding
       and ``tuser`` on every beat
     - ``tests/top_formats.py::partial_beats``, and the framing check of
       every top-level test
   * - Output order equal to input order across modes and passes
     - the scoreboard of every top-level test,
       ``tests/top_table.py::mode_switching``, ``fold/test_fold.py::mixed``
   * - Back-to-back frames that change M, the prior mode and the table bank
     - ``tests/top_frames.py::mode_changes_back_to_back``,
       ``tests/top_table.py::mode_switching``,
       ``tests/top_banks.py::swap_races``
   * - Output backpressure in the middle of a multi-pass symbol
     - ``tests/top_table.py::multipass_backpressure``
   * - A stalled output that fills the output buffer and then holds the
       symbol stream, with nothing lost
     - ``tests/top_cover_corners.py::output_stall_holds_every_credit``
   * - Table banks, swaps with and without MATCH, and refused table writes
     - ``tests/top_banks.py::swap_races``,
       ``tests/top_banks.py::match_swap``,
       ``tests/top_regs.py::table_access``
   * - Register map, reset values, profile legality and access errors
     - ``tests/top_regs.py::reset_values``,
       ``tests/top_regs.py::profile_values``,
       ``tests/top_regs.py::profile_values_after_swap``,
       ``tests/top_regs.py::access_errors``
   * - STATUS, IRQ_ENABLE, ``irq`` and the three counters, with racing
       writes and saturation
     - ``tests/top_counters.py::status_and_irq``,
       ``tests/top_counters.py::counters_clear_and_count``,
       ``tests/top_counters.py::counters_saturate``
   * - Requests in one cycle: a PROFILE write, a SWAP request or a table
       write against a frame start, a STATUS event against its clear, a
       counter increment against a counter write
     - ``tests/top_frames.py::profile_write_races``,
       ``tests/top_banks.py::swap_races``,
       ``tests/top_cover_corners.py::swap_request_at_frame_start``,
       ``tests/top_cover_corners.py::status_clear_races_events``,
       ``tests/top_counters.py::counters_clear_and_count``
   * - Reset in mid traffic, ports held during reset, and an access in the
       first cycle after it
     - ``tests/top_reset.py::reset_mid_traffic``,
       ``tests/top_reset.py::reset_with_priors``,
       ``tests/top_banks.py::table_refused_after_reset``,
       ``fold/test_fold.py::reset_in_traffic``
   * - The 16-QAM example of "Soft demapping" (section Example)
     - ``tests/top_directed.py::example_16qam``
   * - BPSK and QPSK closed forms, equal for max* and max-log
     - ``tests/top_table.py::bpsk_closed_form``,
       ``tests/top_directed.py::qpsk_closed_form``
   * - w = 0, maximum w with z far outside, saturated priors that oppose
       the channel
     - ``tests/top_directed.py::zero_reliability``,
       ``tests/top_priors.py::zero_reliability_with_priors``,
       ``tests/top_directed.py::maximum_reliability``,
       ``tests/top_priors.py::opposing_saturated_priors``
   * - Invariants: axis path against the table path, extrinsic output
       independent of its own prior, negated z_I
     - ``tests/top_table.py::axis_matches_table``,
       ``tests/top_priors.py::extrinsic_ignores_own_prior``,
       ``tests/top_directed.py::negate_in_phase``
   * - max* correction and fold arithmetic at every height, breakpoint and
       extreme leaf
     - ``fold/test_fold.py::heights``, ``fold/test_fold.py::breakpoints``,
       ``fold/test_fold.py::extremes``, ``fold/test_fold.py::multi_pass``
   * - LLR accuracy and GMI targets
     - ``tests/top_accuracy.py`` (reduced counts in ``make test``, the full
       counts with ``tests/full_targets.py``)
   * - Rates with and without priors, and single-pass latency
     - ``tests/top_perf.py::square_rates``,
       ``tests/top_perf.py::square_rates_with_priors``,
       ``tests/top_perf.py::table_rates``,
       ``tests/top_perf.py::single_pass_latency``

Cover points
------------

Each cover point is an SV ``cover property`` at the end of the module
named, inside ``ifndef SYNTHESIS``. ``make coverage`` fails when a cover
point is not hit by at least one of the tests named for it, or when the RTL
holds a cover point that this table does not list.

.. list-table::
   :header-rows: 1
   :widths: 35 40 25

   * - Cover point
     - Condition
     - Hit by
   * - ``iol_ingress.c_last_group_held``
     - A beat's last group waits for the frame's next beat to tell whether it
       ends the frame
     - ``tests/top_formats.py::partial_beats``,
       ``tests/top_frames.py::empty_last_beats``
   * - ``iol_ingress.c_empty_tlast_from_port``
     - An empty ``tlast`` beat on the port is consumed with the group it ends
     - ``tests/top_frames.py::empty_last_beats``
   * - ``iol_ingress.c_empty_tlast_from_buffer``
     - An empty ``tlast`` beat held in the skid buffer is consumed with the
       group it ends
     - ``tests/top_frames.py::empty_last_beats``
   * - ``iol_ingress.c_empty_frame``
     - A frame with no symbol is dropped
     - ``tests/top_frames.py::empty_frames``
   * - ``iol_ingress.c_empty_iterative_frame``
     - An empty iterative frame takes its prior frame
     - ``tests/top_priors.py::empty_iterative_frames``
   * - ``iol_ingress.c_group_waits_priors``
     - A group of an iterative frame waits for its priors
     - ``tests/top_priors.py::prior_frame_shapes``
   * - ``iol_ingress.c_swap_idle``
     - A swap applies between frames
     - ``tests/top_regs.py::profile_values_after_swap``,
       ``tests/top_table.py::mode_switching``,
       ``tests/top_perf.py::table_rates``
   * - ``iol_ingress.c_swap_at_frame``
     - A swap without MATCH applies at a frame start
     - ``tests/top_banks.py::swap_races``,
       ``tests/top_cover_corners.py::swap_request_at_frame_start``
   * - ``iol_ingress.c_swap_at_match``
     - A MATCH swap applies at a frame of its profile
     - ``tests/top_banks.py::match_swap``
   * - ``iol_ingress.c_match_skipped``
     - A frame of another profile starts while a MATCH swap is pending
     - ``tests/top_banks.py::match_swap``
   * - ``iol_prior_gearbox.c_prior_short``
     - PRIOR_SHORT, ``tlast`` before the frame's last prior
     - ``tests/top_priors.py::prior_frame_shapes``
   * - ``iol_prior_gearbox.c_prior_long_in_frame``
     - PRIOR_LONG with the extra priors in a beat already held
     - ``tests/top_priors.py::prior_frame_shapes``
   * - ``iol_prior_gearbox.c_prior_long_after_frame``
     - PRIOR_LONG with the extra priors in a beat that arrives after the frame
       has ended
     - ``tests/top_cover_corners.py::late_prior_tails``
   * - ``iol_prior_gearbox.c_prior_discard``
     - Prior beats are discarded through the next ``tlast``
     - ``tests/top_reset.py::reset_with_priors``
   * - ``iol_prior_gearbox.c_prior_empty_tlast_behind``
     - An empty prior ``tlast`` beat queued behind the last prior is a normal
       end
     - ``tests/top_priors.py::prior_frame_shapes``
   * - ``iol_prior_gearbox.c_prior_empty_tlast_late``
     - An empty prior ``tlast`` beat that arrives after the frame has ended is
       a normal end
     - ``tests/top_cover_corners.py::late_prior_tails``,
       ``tests/top_priors.py::prior_frame_shapes``
   * - ``iol_sched.c_credits_exhausted``
     - The scheduler holds no credit
     - ``tests/top_frames.py::profile_write_races``,
       ``tests/top_cover_corners.py::output_stall_holds_every_credit``
   * - ``iol_sched.c_last_waits_credit``
     - A frame's last group waits for its second credit
     - ``tests/top_frames.py::profile_write_races``
   * - ``iol_sched.c_gap_holds_group``
     - A single-pass group waits out the gap after a multi-pass symbol
     - ``tests/top_table.py::mode_switching``
   * - ``iol_sched.c_four_passes``
     - The fourth pass of a 256-point symbol issues
     - ``tests/top_table.py::table_256apsk``,
       ``tests/top_table.py::multipass_backpressure``,
       ``tests/top_perf.py::table_rates``
   * - ``iol_post.c_fifo_two_beats``
     - Two beats enter the output FIFO in one cycle
     - ``tests/top_table.py::mode_switching``,
       ``tests/top_priors.py::prior_frame_shapes``,
       ``tests/top_square.py::square_256qam``
   * - ``iol_post.c_bypass_and_push``
     - One beat bypasses the FIFO while the second is pushed
     - ``tests/top_formats.py::format_options``,
       ``tests/top_table.py::mode_switching``
   * - ``iol_post.c_all_credits_held``
     - The output FIFO and register hold a beat for every credit
     - ``tests/top_cover_corners.py::output_stall_holds_every_credit``
   * - ``iol_post.c_multi_pass_backpressure``
     - A multi-pass result arrives while the output is backpressured
     - ``tests/top_table.py::multipass_backpressure``
   * - ``iol_regs.c_table_write_at_bind``
     - A table write starts in the cycle a frame binds
     - ``tests/top_banks.py::swap_races``
   * - ``iol_regs.c_table_refused_busy``
     - A table write to the inactive bank is refused while that bank is busy
     - ``tests/top_banks.py::swap_races``
   * - ``iol_regs.c_table_refused_pending``
     - A table write is refused while a swap is pending
     - ``tests/top_banks.py::swap_races``, ``tests/top_banks.py::match_swap``
   * - ``iol_regs.c_swap_refused``
     - A SWAP request is refused while one is pending
     - ``tests/top_banks.py::match_swap``
   * - ``iol_regs.c_old_bank_busy``
     - PENDING is held after a swap because the old bank is busy
     - ``tests/top_banks.py::swap_races``
   * - ``iol_regs.c_profile_write_at_bind``
     - A PROFILE write lands in the cycle a frame binds
     - ``tests/top_frames.py::profile_write_races``
   * - ``iol_regs.c_swap_request_at_bind``
     - A SWAP request lands in the cycle a frame binds
     - ``tests/top_cover_corners.py::swap_request_at_frame_start``
   * - ``iol_regs.c_status_set_and_clear``
     - A STATUS event and a write of 1 to the same bit in one cycle
     - ``tests/top_cover_corners.py::status_clear_races_events``
   * - ``iol_regs.c_counter_write_and_count``
     - A counter write in a cycle with an increment
     - ``tests/top_counters.py::counters_clear_and_count``

Code coverage
-------------

``make coverage`` builds ``iol_top``, its other builds and the fold
wrapper with Verilator ``--coverage-line --coverage-user``, runs the fold
testbench and the top-level suite on them, merges the runs with
``verilator_coverage`` and writes ``build/coverage/report.txt`` with the
line and branch coverage of each file under ``rtl/`` and their total.
Annotated sources are placed in ``build/coverage/annotated``. The target
fails when lines or branches are below 90% in total, when a test fails, or
when a cover point above is not hit. The report also lists every line and
branch left uncovered.

Verilator places a line point on each block of procedural code and a
branch point on each arm of an ``if``, ``case`` or conditional operator,
continuous assignments included. A continuous assignment without a
conditional operator carries no point, and neither does a generate branch
that no build elaborates. A source line counts as covered when every point
that spans it was hit. The points of one module are merged over its
instances and over the builds.

Exclusions are kept in ``dv/coverage/exclusions.txt``, one per line with
its reason. They cover the two packages, the assertion and cover code
inside ``ifndef SYNTHESIS``, constant functions that run at elaboration
only, and two ``default`` items that the select decode cannot reach.
The saturation of the 32-bit counters is reached by
``tests/top_counters.py::counters_saturate``, which preloads the counters
through VPI just below 0xFFFFFFFF, because 2^32 events cannot be
simulated.
