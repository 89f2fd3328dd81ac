Design review
=============

The plan was reviewed before design work by reviewers who had no part in
it and were given only the requirements and the plan. They worked concrete
cases through it and reported the faults they could show. The table keeps
each finding with its failing case, its severity, the fix and the test or
run that covers it. Tests are named as ``file::test`` under ``dv/``.

.. list-table::
   :header-rows: 1
   :widths: 5 35 8 27 25

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covering test or run
   * - R1
     - An 8-entry piecewise-constant max* correction is off by at least
       ln2/16 per operation. Over five fold levels the best such table
       still leaves 0.17 to 0.49% of unsaturated 4096-QAM LLRs beyond
       1 LSB, against a limit of 0.1%.
     - High
     - The eight entries are segments with a value and a slope,
       interpolated linearly, chosen by an error study on the bit-exact
       model before the RTL was frozen.
     - ``make error-study`` (every order, 0 to 45 dB, figures in the
       numerics document), ``tests/top_accuracy.py`` in ``make test``
       and ``make targets`` on the RTL.
   * - R2
     - The w multiply with a 24-bit bracket operand keeps 16 fraction
       bits. At 45 dB the metric error reaches 0.24 and 26.5% of
       4096-QAM LLRs are beyond 1 LSB.
     - High
     - The bracket keeps 22 fraction bits, so the w multiply is
       20 x 30 bits in two stages.
     - ``tests/top_directed.py::maximum_reliability``, the 39 to 45 dB
       points of the accuracy runs.
   * - R3
     - Table points with 18 fraction bits move an unsaturated 16-PSK
       LLR by 0.116 at w = 2^15.
     - Low
     - Table points carry 20 fraction bits (22-bit I and Q).
     - ``tests/top_table.py::psk_boundaries_high_w``,
       ``tests/top_table.py::axis_matches_table``.
   * - R4
     - A frame whose last beat is empty with ``tlast`` has no last slot,
       so no ``tlast`` is sent and the next frame's LLRs join its beat.
       An empty prior beat with ``tlast`` after the last prior raised a
       false PRIOR_LONG.
     - High
     - The ingress releases a beat's last group only after seeing the
       frame's next beat with a symbol or ``tlast``. An empty prior
       ``tlast`` beat right after the last prior is a normal end.
     - ``tests/top_frames.py::empty_last_beats``,
       ``tests/top_priors.py::prior_frame_shapes``.
   * - R5
     - With a swap pending, software rewrites an entry of the incoming
       bank. The I word lands, the frame starts, the swap applies and the
       Q word is refused, so later frames use a mixed entry.
     - Medium
     - Table writes are refused while a swap is pending, and a table
       write completes only when the entry and its norm are stored.
     - ``tests/top_banks.py::swap_races``.
   * - R6
     - A profile with a one-point table, an odd square order or a zero
       order passes the checks and gives m = 0 or a non-integer sqrt(M),
       so a frame can end with no LLRs and no ``tlast``.
     - Medium
     - Square orders must be even from 2 to the build maximum and tables
       from 1 to log2 ``TableDepth`` bits. Other values get PSLVERR.
     - ``tests/top_regs.py::profile_values``.
   * - R7
     - 4096-QAM with S = 1: beat A with one symbol and no ``tlast``, beat
       B empty without ``tlast``, beat C empty with ``tlast``. Releasing
       A's group on any next beat issues it as not last, C has no group
       to carry ``tlast``, and the frame merges with the next.
     - High
     - Empty beats without ``tlast`` are absorbed and do not release the
       held group.
     - ``tests/top_frames.py::empty_tail_sequence``.
   * - R8
     - Table frames A1, A2 on bank 0 and B on a new bank 1 are queued
       back to back. A swap that applies at the next frame start hits A2
       or misses B unless the APB write lands in a short window.
     - Medium
     - A swap request can name a profile index (SWAP.MATCH), and then
       applies only at the first frame start with that index.
     - ``tests/top_banks.py::match_swap``.
   * - R9
     - An empty iterative frame may or may not consume a prior frame,
       and either reading shifts the priors of every later frame.
     - Medium
     - Every iterative symbol frame, empty or not, consumes exactly one
       prior frame, and an empty frame's prior frame is an empty beat
       with ``tlast``.
     - ``tests/top_priors.py::empty_iterative_frames``.
   * - R10
     - After a reset the active bank returns to 0 while the table keeps
       its contents, so table frames can run on a half-written or old
       bank, and a reset during a table write can corrupt an entry.
     - Medium
     - The table is not trusted after reset. BANK.VALID is cleared by
       reset and set by the first applied swap, and table profiles are
       refused until then.
     - ``tests/top_banks.py::table_refused_after_reset``.
   * - R11
     - The level multiply of every slice is a full 16 x 22 multiply,
       although its constant operand is one of six values. At height h
       the slices i and i XOR 2^(h-1) of one axis hold the amplitudes a
       and -a for the same z, so one product is the exact negative of the
       other, and half of the 128 partial-product arrays repeat a value
       that another slice already forms.
     - Low
     - None yet. Sharing needs two slice variants (slices whose label has
       odd parity compute, the others take their partner's partial
       products through a six-way select and negate the sum), so the fix
       is not local to a slice. One 16 x 22 multiply is 540.6 um^2 after
       synthesis (``make synth SYN_TOP=iol_mult``).
     - ``make synth SYN_TOP=iol_slice``.
