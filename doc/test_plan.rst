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
   * - ``make targets``
     - the full accuracy and GMI set on the RTL, for the AWGN and the fading
       channel (``TARGETS_FILTER=fading`` runs the fading cases only), and
       the iterative loop with its full counts (``tests/full_targets.py``)
   * - ``make error-study``
     - the same accuracy and GMI set on the bit-exact model
       (``STUDY_CHANNELS=fading`` runs one channel)
   * - ``make gates``
     - synthesis of the build ``l1-q6-t16-w4`` and the gate-level tests on
       its netlist in Icarus, outside CI
   * - ``make gates-rtl``
     - the gate-level tests on the elaborated RTL of the same build
   * - ``make formal``
     - the SymbiYosys proofs of ``doc/formal.rst``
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
       ``tests/top_regs.py::table_access``,
       ``tests/top_rare.py::match_swap_rounds``,
       ``tests/top_rare.py::table_refused_busy_bank``
   * - Register map, reset values, profile legality and access errors
     - ``tests/top_regs.py::reset_values``,
       ``tests/top_regs.py::profile_values``,
       ``tests/top_regs.py::profile_values_after_swap``,
       ``tests/top_regs.py::access_errors``
   * - STATUS, IRQ_ENABLE, ``irq`` and the three counters, with racing
       writes and saturation
     - ``tests/top_counters.py::status_and_irq``,
       ``tests/top_counters.py::counters_clear_and_count``,
       ``tests/top_counters.py::counters_saturate``,
       ``tests/top_rare.py::counter_clear_races_count``
   * - Requests in one cycle: a PROFILE write, a SWAP request or a table
       write against a frame start, a STATUS event against its clear, a
       counter increment against a counter write
     - ``tests/top_frames.py::profile_write_races``,
       ``tests/top_banks.py::swap_races``,
       ``tests/top_cover_corners.py::swap_request_at_frame_start``,
       ``tests/top_cover_corners.py::status_clear_races_events``,
       ``tests/top_counters.py::counters_clear_and_count``,
       ``tests/top_rare.py::counter_clear_races_count``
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
   * - LLR accuracy and GMI targets on the fading channel
     - ``tests/top_accuracy.py::accuracy_fading_qpsk`` to
       ``accuracy_fading_64apsk``, full counts only, with
       ``tests/full_targets.py``
   * - Symbols through flat Rayleigh fading, fast and slow, with w from 0 to
       the top code in one run, clipped z and w, with backpressure
     - ``tests/top_fading.py::fading_mixed_orders``
   * - The fading channel and equalizer model: mean \|h\|^2, the law of w,
       clip counts against their expected share, coherence, and exact
       quantization and clipping on chosen points
     - ``model/test_model.py::test_fading_gain_power_and_distribution``,
       ``test_slow_fading_power_and_coherence``,
       ``test_equalizer_quantization_on_chosen_points``,
       ``test_equalizer_clip_counts_match_theory``,
       ``test_equalizer_w_distribution``,
       ``test_fixed_against_double_on_fading``
   * - Rates with and without priors, and single-pass latency
     - ``tests/top_perf.py::square_rates``,
       ``tests/top_perf.py::square_rates_with_priors``,
       ``tests/top_perf.py::table_rates``,
       ``tests/top_perf.py::single_pass_latency``
   * - Iterative demapping with an LDPC decoder, with Gray and
       set-partitioning labels (see Iterative loop below)
     - ``tests/top_loop.py::loop_gray_16qam``,
       ``tests/top_loop.py::loop_sp_8psk``,
       ``tests/top_loop.py::loop_priors_first``,
       ``model/test_ldpc.py``
   * - Order and LLR count across passes, credits, nothing lost or
       duplicated, and progress within a bound
     - ``make formal`` (every job), and the SVA twins of its properties,
       which every top-level test runs
   * - Control outputs known after reset from X
     - ``make gates``, the gate-level run of the synthesized netlist from X
       in Icarus, outside CI (``gates/gates_top.py::reset_from_x``). The RTL carries no ``$isunknown`` checks,
       because Verilator is two-state and such a check can never fail
       there.

Iterative loop
--------------

The loop tests place ``iol_top`` in a BICM-ID receiver. The testbench
builds two quasi-cyclic LDPC codes from a fixed seed, of rate 1/2 and 3/4.
Both are 2304 bits long with a lifting size of 96, and their Tanner graphs
have no 4-cycles. The parity part is a staircase of identity blocks, so you
encode by running sums. The decoder (``iol_model.ldpc``) runs 20 layered
iterations of normalized min-sum with a scale of 0.75 and returns its
extrinsic LLRs, the posterior minus the input. A random interleaver with a
fixed seed places the code bits of every codeword on the demapper's bit
positions.

Each pass sends the held symbols of every codeword as one frame, with the
decoder's extrinsic LLRs as its prior frame. The priors are rounded half
away from zero to codes at LSB 2^s_in and saturated at +-127, and the first
pass sends zeros. The profile is iterative with extrinsic output and
s_in = s_out = -2. The design's LLRs go back through the deinterleaver to
the decoder. The scoreboard compares every beat of every pass with the
bit-exact model, with random backpressure of 0.3 on all three streams.
The channel is AWGN with the same w for every symbol, and each point runs
four passes.

.. list-table::
   :header-rows: 1

   * - Case
     - Constellation
     - Code
     - ``make test``
     - ``make targets``
   * - ``loop_gray_16qam``
     - square 16-QAM, Gray labels
     - rate 3/4
     - 3 codewords at 10.25 dB
     - 32 codewords at 10.0, 10.25 and 10.5 dB
   * - ``loop_sp_8psk``
     - 8-PSK table with natural (set-partitioning) labels
     - rate 1/2
     - 3 codewords at 6.5 dB
     - 32 codewords at 6.0, 6.5 and 7.0 dB

The expected outcome comes from the same loop run on the double-precision
model (``iol_model.loop.run_double``). It uses the same code, interleaver,
information bits and noise samples, the exact log-MAP demapper on the same
quantized z and w, and unquantized LLRs in both directions. A point passes
when both of these hold:

* Tolerance. The information-bit errors after the last pass lie between
  those of the double-precision loop at Es/N0 + 0.25 dB and at
  Es/N0 - 0.25 dB, run on the same noise samples scaled to that Es/N0.
* Convergence, for set-partitioning labels only. The errors after the last
  pass are fewer than after the first, in the design's loop and in the
  double-precision loop.

The tolerance is a window in Es/N0 rather than in bit error rate. Near the
waterfall one codeword that decodes in one loop and fails in the other
moves the count by tens to hundreds of errors, and a fixed window in bit
error rate would have to be wide enough to miss real faults. The design's
loop differs from the double-precision loop only by the rounding of LLRs
and priors to 8-bit codes at LSB 1/4 and their saturation at 31.75. The
window leaves room for that and for the chance of single codewords, while
a fault in how priors reach the demapper moves the result well outside
it. On the bit-exact model, priors in reversed bit order, priors of the
previous symbol and negated priors all fail the check
(``model/test_ldpc.py::test_window_rejects_broken_priors``).
A prior weight off by a factor of two is a milder fault, which the window
does not always catch.

With Gray labels the priors change the demapper's extrinsic LLRs very
little, so the errors of a Gray loop do not fall reliably from pass to pass
at these lengths, and the Gray case checks the tolerance only. The
set-partitioned 8-PSK loop gains far more from its priors and carries the
convergence check.

``loop_priors_first`` is a directed case. The decoder's
prior frame, two to seven beats long, is sent five cycles ahead of its QPSK
symbols with no backpressure, three times in a row, and every beat is
scored.

Fading channel
--------------

The AWGN channel of the accuracy and GMI tests gives every symbol of a
frame the same w. The fading channel of ``iol_model.channel`` is the modem's
case instead, where w changes from one symbol to the next. A label is sent
as y = h x + n over flat Rayleigh fading, with h circular Gaussian of unit
mean power and n of power N0 = 10^(-Es/N0 / 10), so Es/N0 is the average
over the fades. A one-tap equalizer with the exact h gives
z = y h*/\|h\|^2 and w = \|h\|^2/N0. Both are rounded to the input formats
and clipped to the port ranges, and the channel reports how many symbols had
z (either component) or w clipped. A symbol with h = 0 is sent with z = 0
and w = 0.

h is drawn afresh for every symbol, or as a first-order Gauss-Markov
process whose autocorrelation falls to 1/2 after a stated number of
symbols (the coherence). The accuracy and GMI measurements use a fresh h per
symbol, because their figures depend only on the distribution of z and w
over symbols. ``tests/top_fading.py::fading_mixed_orders`` alternates the
two, with a coherence of 8 symbols, so that w also drifts within a frame.

Deep fades give w near zero and a far z. From the law of \|h\|^2, about
1.3 % of QPSK symbols at 0 dB have z clipped and 3.1 % have w = 0 (all-zero
LLRs), and 12.6 % of symbols at 45 dB have w clipped at the top code. The
model tests of ``make test`` check the channel's counts against these
shares. The reference of the accuracy figures is
the double-precision model on the same clipped codes, and the rules are the
ones of the AWGN measurement. The GMI points are chosen on the fading
channel's own window, where the exact GMI lies between 50 % and 95 % of m.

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
       ``tests/top_perf.py::table_rates``,
       ``tests/top_rare.py::table_refused_busy_bank``
   * - ``iol_ingress.c_swap_at_frame``
     - A swap without MATCH applies at a frame start
     - ``tests/top_banks.py::swap_races``,
       ``tests/top_cover_corners.py::swap_request_at_frame_start``
   * - ``iol_ingress.c_swap_at_match``
     - A MATCH swap applies at a frame of its profile
     - ``tests/top_banks.py::match_swap``,
       ``tests/top_rare.py::match_swap_rounds``
   * - ``iol_ingress.c_match_skipped``
     - A frame of another profile starts while a MATCH swap is pending
     - ``tests/top_banks.py::match_swap``,
       ``tests/top_rare.py::match_swap_rounds``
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
       ``tests/top_square.py::square_256qam``,
       ``tests/top_rare.py::fifo_two_beat_push``
   * - ``iol_post.c_bypass_and_push``
     - One beat bypasses the FIFO while the second is pushed
     - ``tests/top_formats.py::format_options``,
       ``tests/top_table.py::mode_switching``,
       ``tests/top_rare.py::fifo_two_beat_push``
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
     - ``tests/top_banks.py::swap_races``,
       ``tests/top_rare.py::table_refused_busy_bank``
   * - ``iol_regs.c_table_refused_pending``
     - A table write is refused while a swap is pending
     - ``tests/top_banks.py::swap_races``, ``tests/top_banks.py::match_swap``,
       ``tests/top_rare.py::match_swap_rounds``
   * - ``iol_regs.c_swap_refused``
     - A SWAP request is refused while one is pending
     - ``tests/top_banks.py::match_swap``
   * - ``iol_regs.c_old_bank_busy``
     - PENDING is held after a swap because the old bank is busy
     - ``tests/top_banks.py::swap_races``,
       ``tests/top_rare.py::table_refused_busy_bank``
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
     - ``tests/top_counters.py::counters_clear_and_count``,
       ``tests/top_rare.py::counter_clear_races_count``

Rare cases
----------

Five cover points mark cases that ordinary traffic reaches only now and
then. The tests of ``tests/top_rare.py`` reach each of them many times with
random output backpressure, score every LLR beat bit-exactly against the
model, and count their cases from the ports or from the model, never from
the RTL. A test fails when its count falls below the minimum below.

``fifo_two_beat_push`` sends 150 frames of 64-, 1024- and 4096-QAM, with
and without priors, and draws most frame lengths so that the frame's last
slot completes one LLR beat and flushes the next. Such a slot enters the
output FIFO as two beats, or as one beat that bypasses an empty FIFO and
one that is pushed, so the two cover points together count every such
frame.

``match_swap_rounds`` runs 30 rounds. Each loads the inactive bank,
requests a MATCH swap for a random profile while frames of the other
profiles run, and then sends a frame of that profile. BANK must keep the
old ACTIVE and PENDING until a matching frame has started, and show the
other bank afterwards.

``table_refused_busy_bank`` runs 12 rounds. Each holds the output until
one-beat table frames back up into the ingress, requests a swap, and then
writes the old bank eight times while its frames wait for credits. A write
counts when the BANK reads just before and after it both show the other
bank active and this bank busy, and it must get PSLVERR. Once the traffic
has drained, every refused entry must read back as loaded, and later frames
on that bank are scored with the table as loaded.

``counter_clear_races_count`` writes LLR_COUNT or FRAME_COUNT 160 times
while 256-QAM frames of one or two beats leave. After each write it holds
the output and reads the counter, which must equal exactly the LLRs (or
the beats with ``tlast``) handed over from the cycle before the write's
access phase on. A write counts as a race when that cycle holds a
handshake, or a beat with ``tlast`` for FRAME_COUNT. SAT_COUNT is not
raced, because the specification times its count to the post unit rather
than to a port.

.. list-table::
   :header-rows: 1
   :widths: 28 32 10 10 20

   * - Test
     - Counted case
     - Minimum
     - Count
     - Cover point hits
   * - ``fifo_two_beat_push``
     - frames whose last slot spans two output beats
     - 100
     - 137
     - ``c_fifo_two_beats`` 111, ``c_bypass_and_push`` 26
   * - ``match_swap_rounds``
     - MATCH swaps taken
     - 30
     - 30
     - ``c_swap_at_match`` 30
   * - ``match_swap_rounds``
     - frames of other profiles started while a MATCH swap waits
     - 45
     - 86
     - ``c_match_skipped`` 86
   * - ``table_refused_busy_bank``
     - refused writes to the inactive busy bank
     - 60
     - 96
     - ``c_table_refused_busy`` 96
   * - ``counter_clear_races_count``
     - racing writes to LLR_COUNT and FRAME_COUNT
     - 15 each
     - 68 and 44
     - ``c_counter_write_and_count`` 112

The counts were measured on the default build with
``IOL_COVERAGE=1 python3 -m pytest -v dv/tests/test_top.py -k top_rare``,
which runs these tests on the seeds and coverage build of ``make coverage``.
The hits are read from each run's ``coverage.dat``.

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

Gate-level checks
-----------------

``make gates`` synthesizes the whole top level at the smallest tested
build, ``l1-q6-t16-w4``, with the OpenROAD flow from ``syn/config.mk`` and
``syn/constraint.sdc``. Only the top (the wrapper ``iol_top_build``), the
file list and the build's parameters differ from ``make synth``. The
netlist ``1_2_yosys.v`` is then simulated in Icarus Verilog with the
platform's RVT cell models from ``$FLOW_HOME/platforms/asap7``, and the
cocotb tests in ``gates/gates_top.py`` drive it. A netlist keeps no
internal signal names, so these tests reach the design through its ports
only, with the same environment, model and scoreboard as the RTL tests.
``make gates`` runs outside CI and fails when the netlist, the cell models,
Icarus or a test result is missing.

Nothing in the netlist is initialized, so every flop starts at X. The
testbench drives every input to 0 from time zero and asserts ``rst_ni``
before the first clock edge.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Test
     - What it checks
   * - ``reset_from_x``
     - The control outputs (``s_axis_sym_tready``, ``s_axis_prior_tready``,
       ``m_axis_llr_tvalid``, ``m_axis_llr_tlast``, ``pready``,
       ``pslverr`` and ``irq``) are known while reset is held, in the last
       cycle of reset and in every cycle after it. Six frames of QPSK, 16-QAM
       and 64-QAM follow, with priors, extrinsic and max-log output and
       backpressure on all three streams, scored against the model.
   * - ``example_16qam``
     - The 16-QAM example of "Soft demapping" (section Example) lies
       within 1 LSB of the document's values and matches the model exactly.
   * - ``random_frames``
     - Two random frames for each of the build's seven modes (three
       square, four table), with random formats and priors and backpressure
       on all three streams. The LLR beats, STATUS, the counters and ``irq``
       are compared with the model.

Every test samples the control outputs at each falling edge from the end of
reset on and fails on any X or Z.

The same tests also run on the RTL with ``make gates-rtl``. Icarus does
not parse the assignment patterns of ``iol_pkg``, so this target has Yosys
elaborate the RTL (``read_slang`` and ``proc`` in ``syn/gates_rtl.tcl``)
and write it out as plain Verilog. That view keeps the word-level
operators, and its X behaviour is that of the elaborated processes rather
than of the source text. Use it to debug the harness, and rely on the
netlist run for the start from X.

Two runs of ``make gates`` gave the following results. The first
synthesized the netlist and the second reused it. Where the two runs
differ, both times are given, because they vary with the load on the
machine. The netlist is simulated with zero cell delays and no SDF, so
these runs check function and X behaviour only, not timing.

.. list-table::
   :header-rows: 1
   :widths: 40 40 20

   * - Run
     - Result
     - Command
   * - Synthesis of ``iol_top_build`` at ``l1-q6-t16-w4``
     - 432,952 cells, 52,725 um^2, 22 min 18 s, 7.2 GB peak
     - ``make gates``
   * - Icarus compilation of the netlist
     - 80 s and 94 s
     - ``make gates``
   * - ``reset_from_x`` on the netlist
     - pass, 195 s and 291 s, every control output X before reset and
       known from reset on
     - ``make gates``
   * - ``example_16qam`` on the netlist
     - pass, 125 s, codes 7, -2, -3 and -6 at LSB 1
     - ``make gates``
   * - ``random_frames`` on the netlist
     - pass, 173 s and 275 s, 14 frames
     - ``make gates``
   * - Simulation of the three tests on the netlist, with loading
     - 553 s and 793 s
     - ``make gates``
   * - The three tests on the elaborated RTL
     - pass, under 30 s in total
     - ``make gates-rtl``

Layout
------

``make pnr`` lays out blocks of the design with the OpenROAD flow scripts
for ASAP7, which ``FLOW_HOME`` must name. Every block runs the stock flow
from synthesis to a routed and filled layout, with ``syn/config.mk`` and
``syn/constraint.sdc``, the same files that ``make synth`` uses. A block
sets only its top module and, where it needs one, a reduced build. The
clock period is 1876 ps (533 MHz). Timing is analysed with extracted
parasitics at the WC corner (slow, 0.63 V, 100 C) and the BC corner (fast,
0.77 V, 25 C).

You can lay out one block with ``make pnr-<block>`` (for example
``make pnr-iol_sched``) or choose the blocks with ``PNR_BLOCKS``. Each
layout runs OpenROAD on ``PNR_CORES`` threads (4). The work folder of a
block is ``build/pnr/<block>``, and its table is written to ``report.txt``
there.

A block passes when every signal net is routed, the detailed router leaves
no DRC violation, and the worst setup and hold slack are not negative at
either corner. ``syn/pnr_report.py`` reads these figures from the flow's
logs and reports and prints one table. It fails when a report, a step log
or a section is missing, when a step did not finish, when a line it reads
cannot be parsed, and when a block misses one of the conditions above.

Every port has its own minimum and maximum delay, referred to a virtual
clock that stands for the clock tree in front of the flops at the far end.
The values and their reasons are in the SDC. The only timing exception is
the top's asynchronous ``rst_ni``. Hold is repaired by the flow, with a
10 ps margin because the repair runs before detailed routing. A setup miss
must be fixed in the RTL, never by relaxing the clock.

.. list-table::
   :header-rows: 1
   :widths: 20 20 60

   * - Block
     - Top
     - Build
   * - ``iol_sched``
     - ``iol_sched``
     - default
   * - ``iol_maxstar``
     - ``iol_maxstar``
     - default, one max* cell of the fold
   * - ``iol_ingress``
     - ``iol_ingress``
     - default
   * - ``iol_regs-t16``
     - ``iol_regs_build`` (``syn/iol_regs_build.sv``) around ``iol_regs``
     - default with ``TableDepth`` 16, because the default's two banks of
       256 entries are flip-flop arrays

The results below were measured with ``make pnr-<block>`` on a shared
machine, so run times are only a guide. Cells are counted after synthesis
and after layout, where hold, port and repair buffers, tie cells and clock
buffers are added and fill and tap cells are left out. Slack is given as
WNS / TNS in ps.

.. list-table::
   :header-rows: 1

   * - Block
     - Synthesized cells
     - Placed cells
     - Area (um^2)
     - Routed nets
     - DRC
     - WC setup
     - WC hold
     - BC setup
     - BC hold
     - Time (min)
     - Peak memory (MB)
   * - ``iol_sched``
     - 2,371
     - 4,343
     - 486.0
     - 4,810 of 4,810
     - 0
     - 803.4 / 0.0
     - 15.3 / 0.0
     - 1024.5 / 0.0
     - 37.0 / 0.0
     - 41.5
     - 2,108
   * - ``iol_maxstar``
     - 1,334
     - 1,405
     - 162.0
     - 1,458 of 1,458
     - 0
     - 836.5 / 0.0
     - 29.2 / 0.0
     - 1168.6 / 0.0
     - 21.1 / 0.0
     - 5.3
     - 1,704

Both blocks pass. Of the 4,343 placed cells of ``iol_sched``, 1,510 are
buffers that the flow's timing repair added (port buffers, hold buffers and
design repair).

The synthesis step of ``make pnr-<block>`` counts 26,059 cells for
``iol_ingress``, 36,557 for ``iol_regs-t16`` and 104,837 for ``iol_post``.
``iol_regs-t16`` has not yet been laid out. A layout of ``iol_ingress``
passed global routing with positive setup slack after about 26 minutes,
and was stopped after 28 minutes of detailed routing at 7.4 GB, with 7,897
router violations after the first pass and 993 after the second, so it has
no result yet.
``iol_post`` is not in the list, because a layout of that size does not fit
a 24 GB machine (60,000 cells on ASAP7 already need about 18 GB). It must
be laid out at a reduced build or split. No layout of ``iol_axis``,
``iol_point``, ``iol_fold`` or the top has been run.
