Design review
=============

The architecture was reviewed before design work by working concrete cases
through it. A second review of the architecture and the requirements added
R9 to R13, and a review of the stage windows sized by their work, the
overload marking and the extra read register added R14 to R16. Every finding
below changed the specification or the design, and each row names the test
or run that covers it.

Later reviews numbered their findings afresh, so the same identifier can
name different findings in different sections. A finding is therefore
cited by section and identifier (for example Row-only re-decode, R16).

.. list-table::
   :header-rows: 1
   :widths: 6 40 8 30 16

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - R1
     - A (64,57) row with one error in the extension position, outside the
       least reliable set, is never corrected: pattern 0 fails parity and
       the other patterns miscorrect.
     - high
     - The solver corrects positions 0 to n-2 and the extension bit is
       recomputed for even parity. It can be an eighth changed position,
       enters the metric and the competitor scan.
     - engine_extension_error (each code), top_extension (rows and columns, each square mode), model test
   * - R2
     - A reset in mid-stream shifts every later block onto the wrong
       descriptor, and a missing `tlast` swallows the next block.
     - high
     - Blocks start only at a `tuser` start marker. Beats after a reset or a
       framing error are dropped up to the next marker and take no
       descriptor. An output block in flight at reset is abandoned without
       `tlast`.
     - top_reset, top_reset_input, top_framing
   * - R3
     - A fully erased block decodes to the all-zero codeword and is
       reported as a clean success.
     - high
     - Erasure overload withholds success and marks the lines. One fully
       erased row is not an overload.
     - top_erasures, model test
   * - R4
     - The power target cannot be met with early exit alone, and a baseline
       with skipping on bounds the ratio near 55%.
     - high
     - None in the design. The baseline is the same descriptor with early
       termination off, as the requirement states it, so skipping and
       pattern reduction stay on in it and the target is missed at 48.8%
       (README, Known issues). The model predicts the enable count exactly.
     - top_power (enable count of every block against the model, ratio against 35%), ``make model-power`` (200 blocks)
   * - R5
     - With R' up to 62 a five-position candidate saturates the metric and
       the extrinsic turns against the decision.
     - medium
     - R' saturates to -31..31, so a metric is at most 248.
     - top_erasures (wrong-sign saturated inputs), engine_all_31, engine_wrong_sign
   * - R6
     - Two competitor table updates per cycle through a 256-entry
       multiplexer do not fit the clock, and the engine buffers were missing
       from the storage budget.
     - medium
     - The table update is split or pipelined with forwarding, and the
       storage table includes the engine buffers.
     - engine_same_correction, ``make synth`` and ``make pnr`` of vx_engine
   * - R7
     - With k_c = 239 the encoder's last 8-row column step reads a stale
       row of an earlier block into every column parity.
     - medium
     - Rows at or beyond k_c are masked and the column pass ends with a
       step of k_c mod 8 rows.
     - encoder, encoder_backpressure (stale buffer contents before each block)
   * - R8
     - A descriptor with p = 4 and reduced p = 7 is accepted.
     - medium
     - A push with reduced p outside 3 to p is refused.
     - apb_regs, top_apb
   * - R9
     - Six rows and six columns with six scattered erasures each, every
       erasure alone in its crossing line, decode correctly but the first
       overload rule withheld success and marked twelve good lines.
     - high
     - Only erasures in heavy rows count against the columns, and overload
       needs at least d_r stuck columns (decoding rules, Erasures and
       erasure overload).
     - top_erasures, model test
   * - R10
     - Counting failing lines of the dimension just decoded starts pattern
       reduction after the first row half-iteration of a t=1 block, because
       every row decodes to a codeword.
     - high
     - The count is failing rows plus failing columns after the
       half-iteration.
     - model test (reduction stays off after a row half-iteration with failing columns), top_modes
   * - R11
     - The encoder had no rule for a short or long input block, so one
       design shifted every later block and wrote valid codewords of wrong
       data.
     - high
     - Encoder framing as on the decoder input, with zero padding, an error
       bit and the tag of the block.
     - encoder, encoder_eager_descriptors, top_encoder_framing
   * - R12
     - After a reset in mid-block the receiver of either output stream
       cannot find the start of the next block.
     - high
     - `tuser[0]` marks the first beat of a block on both output streams.
     - top_reset, top_reset_encoder
   * - R13
     - A status record read over APB in sixteen or more words can mix two
       blocks when the next block completes between the reads.
     - medium
     - A read of LAST_STATUS0 copies the whole record into a shadow that
       serves the other words.
     - apb_regs, top_apb
   * - R14
     - Eleven heavy rows of a (256,239)-squared block with staggered erasure
       bursts make six stuck columns but only one row that cannot be
       resolved, and 36 heavy rows with one erasure each in six columns make
       an overload with no such row. Both blocks can be resolved, but success
       was withheld and a rewrite asked for.
     - medium
     - Rows with at least d_r erasures in stuck columns are dead, columns
       with at least d_c erasures in dead rows are dead, and an overload
       needs d_r dead columns. The maps hold the dead rows and columns
       (decoding rules, Erasures and erasure overload).
     - top_erasure_staggered, top_erasure_marking, top_erasures, model test
   * - R15
     - The pattern decoder ran on the union of the stage A and B clocks, so
       in a half-iteration in which every line skips its solver was still
       clocked for every stage A window, which the enable count does not
       include.
     - medium
     - The intake part of the pattern decoder runs on the stage A clock and
       the pattern part on the stage B clock. No engine flop is on a clock
       outside the four counted stage enables.
     - engine tests (assertions that each part is idle while its stage
       clock is stopped), top_power
   * - R16
     - After an overloaded block `s_llr_tready` stays low for the dead-row
       pass, which the interface did not state, so a port checker written
       from it disagrees with the unit.
     - low
     - The interface gives the hold after the last beat with and without the
       pass (interface, LLR input).
     - input formatter assertions on the load-done timing, run by
       top_erasures, top_erasure_marking and top_erasure_staggered

Shortened codes and return path
-------------------------------

The plans for shortened component codes and for the extrinsic return path
were reviewed in the same way before their design work. The rows below keep
the identifiers of that review, which are separate from those of the table
above.

.. list-table::
   :header-rows: 1
   :widths: 6 40 8 30 16

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - R9
     - The return pass adds an extrinsic copy that the block never wrote.
       A block that ran eight half-iterations with the return off leaves
       the extrinsics of its half-iterations 6 and 5 in the two copies. A
       following block with the return on fails at a limit of 1, and its
       frame is its own W0 plus the stale W5. With a limit of 0 the frame
       is the two stale values, and after a reset it is unknown.
     - high
     - A copy is read only when a half-iteration of the block wrote it, the
       row copy after one or more half-iterations and the column copy after
       two or more, and counts as zero otherwise. After zero
       half-iterations the pass writes zeros without reading (decoding
       rules, Return frame).
     - top_return_r9 (limits 0, 1, 2 and 8, an overloaded block at the
       zero-iteration exit and a block cut by an early ``tlast``, each
       behind a block of eight half-iterations with the return off, and the
       first blocks after a reset), top_return_short, top_return_reset,
       top_return_loop, model test
   * - R10
     - When n_r'/8 is odd, the missing second word of a line's last beat
       lands on a live word. With n_r' = 248, word 31 of row 3 is bank 11 at
       address 31, which is word 0 of row 27, so loading line 235 would
       overwrite positions 0 to 7 of row 27. Unload and encoder row reads
       would fetch foreign words in the same way.
     - high
     - The last beat of a line with an odd word count requests only word
       2b on every row-wise port, and lanes or bits past the line are
       zero. No port requests a word of a row or column that the block does
       not have, including the half-empty last group of a half-iteration.
     - top_short_r10, top_short_codes, top_short_loop, top_short_encoder,
       the soft array's assertions that no port requests a word outside the
       block, and the address-map proofs at odd multiples of eight
       (dv/formal/array)
   * - R11
     - Shortened blocks were said to decode in proportionally fewer cycles.
       A (128,111)-squared block at p = 5 and eight half-iterations takes
       about 3,200 cycles for 12,321 bits, because the slot never drops
       below 2^p and the pipeline fill does not shrink.
     - medium
     - The claim is withdrawn. The rate target stays on the unshortened
       (256,239)-squared mode, and the specification gives measured cycles
       per block for shortened modes.
     - top_short_rate (table in the README), top_throughput unchanged
   * - R12
     - The return pass writes the LLR store, against the rule that the
       channel LLRs of a block are written once and only extrinsics are
       rewritten.
     - low
     - No change of structure. The store is written only after the block's
       decoding has ended and then holds the return values, so the channel
       LLRs of a block are still written once and decoding still rewrites
       only extrinsics. A separate return store would cost about 786 kbit.
     - the return-frame tests of R9, and the scheduler's assertion that the
       return pass writes the LLR store only for a buffer whose decoding
       has ended (microarchitecture, Return path)

Servo hints
-----------

The plans for the servo hints, the row-only re-decode and a third code
dimension were reviewed together in the same way before their design work,
and the findings were numbered R13 to R20. The findings on the servo hints
(R13, R14 and R17) are given here, those on the row-only re-decode (R15,
R16 and R18) in the next section and those on the third dimension (R19 and
R20) in the section after it. None of these identifiers refers to a row of
the tables above.

.. list-table::
   :header-rows: 1
   :widths: 6 40 8 30 16

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - R13
     - Hint lists and LLR blocks pair one block apart after a reset. Lists N
       to N+2 are sent, and the reset falls after two records of list N
       and before the first LLR beat of block N. The hint input then drops
       to list N+1 while the LLR input takes block N, so block N is erased
       at the intervals of list N+1 and every later block takes the list of
       the block after it, with no flag. A reset between list N and block N
       does the same.
     - high
     - A list starts with a header that carries the block's tag and a
       record count. A list whose tag differs from the block's is not
       applied, its header is kept for the next block with hints, and the
       block's status sets the hint mismatch flag. The hint input can then
       be at most one list ahead, so the two inputs pair again from the
       next block (interface, Hint input).
     - top_hint_r13_mid, top_hint_r13_between (every later block checked
       against the model, the first with the mismatch flag),
       top_hint_mismatch, top_hint_reset_first_cycle, the resets on the
       hint input of the random seeds, the input unit's assertion that a
       table is applied only to the block whose tag its header carried
   * - R14
     - A hint list without `tlast` hangs the decoder. List N has two
       records and no `tlast`, later blocks take no list, and
       `s_llr_tready` stays low for ever. A `tuser` that cut a list also
       loaded the next list into the one record table before block N was
       compared.
     - medium
     - The length of a list comes from its header's count, so a list ends
       after its counted records. A missing or early `tlast`, a count above
       eight and a cutting `tuser` set the hint framing flag. A cutting
       header is kept and compared only after the current block has
       loaded.
     - top_hint_r14_no_tlast, top_hint_r14_cut, top_hint_r14_early_tlast,
       top_hint_r14_count, the hint framing draws of the random seeds
   * - R17
     - The hint comparison was described as two comparisons per record,
       which gives no lane offset, and a pipeline stage of its own would
       lengthen the released hold after every block by a cycle.
     - low
     - Each record's two subtractions, the clamp to the beat and the lane
       mask are formed one beat ahead from the line counters and
       registered, so a beat meets its mask in a flop and the released
       load timing stands (microarchitecture, Hint lists).
     - top_hint_r17 (blocks with hints load in as many cycles as the same
       blocks with the hinted positions flagged instead, with the released
       hold), top_hint_throughput

Row-only re-decode
------------------

These rows are the findings of the same review on the row-only re-decode.
R15 and R16 here are not the R15 and R16 of the first table.

.. list-table::
   :header-rows: 1
   :widths: 6 40 8 30 16

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - R15
     - Row-only blocks met the released erasure overload rule. Six fully
       erased listed rows of a (256,239)-squared block make every column
       stuck and declare an overload with an all-ones column map, while up
       to five erased rows leave every all-zero row a codeword, and the
       block leaves after zero half-iterations as valid.
     - medium
     - In a row-only block column erasures are not counted and overload is
       never declared. A listed row with at least d_r erasures is dead and
       fails (decoding rules, Row-only re-decode).
     - top_row_r15 (one to six fully erased listed rows of a (256,239)
       block beside clean ones, the six alone at limits of 1 and 0, and six
       rows erased by a hint list), top_row_zero_exit (a dead listed row in
       a clean block, and five erasures that leave a row a codeword),
       top_row_mixed (a shortened frame with a dead listed row), model test
   * - R16
     - A row-only block of parity rows only has no data beat. With a map of
       row 250 and k_c' = 239 the first-beat marker has no beat to mark.
     - medium
     - `m_dec_tuser[0]` marks the first beat of every block, which is the
       first status beat of a block without data beats (interface, Decoded
       output).
     - top_row_parity (parity rows of each code and of shortened codes,
       between blocks with data beats), top_row_reset (a reset in the
       status beats of such a block), model test
   * - R18
     - A row-only block reported as a success breaks the requirement that
       success means every row and every column of the block is a codeword.
     - low
     - A row-only block never succeeds. Its rows-valid bit gives its result,
       and STAT_DEC_FAILED and IRQ_STATUS.DEC_FAIL take the block when that
       bit is clear.
     - top_row_r18 (blocks with the bit set ahead of every failing block,
       then set and clear in turn beside blocks of both dimensions), the
       status, counters and interrupts of the other top_row tests
       (top_row_maps, top_row_short, top_row_parity, top_row_r15,
       top_row_zero_exit, top_row_skipping, top_row_mixed, top_row_reset,
       top_row_rewrite, top_row_refused and top_row_framing) and of
       top_random_5 and top_random_7, model test

Third code dimension
--------------------

These rows are the findings of the same review on the third code
dimension.

.. list-table::
   :header-rows: 1
   :widths: 6 40 8 30 16

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - R19
     - The 3D overload rule as first planned declared an overload on blocks
       that decode. A 40 x 40 x 40 block with 2.5% random erasures has about
       28 rows, 28 columns and 28 depth lines with at least four erasures,
       past the thresholds of 16, although peeling resolves every erasure
       (40 of 40 random blocks).
     - high
     - The peeling rule of 2D blocks is extended to three dimensions, with
       heavy rows, stuck columns and depth lines, dead rows, dead columns
       and dead depth lines, and the product thresholds on the dead lines.
       It still flags every codeword hidden in the erasures (decoding rules,
       Erasure overload of a 3D block).
     - top_3d_erasures (40 x 40 x 40 blocks with about 2.5% random erasures,
       each with at least 16 lines of every dimension holding four or more
       erasures, decode with no overload, and an erased 4 x 4 x 4 box is an
       overload), top_3d_plane (one erased plane decodes), model test
   * - R20
     - The failing maps of a 3D block are projections over the planes.
       Failing rows (2, 5) and (9, 17) leave four candidate rows, and eight
       failing rows up to 64, so the maps cannot choose rows to rewrite.
     - low
     - The specification states that the maps of a 3D block are diagnostic
       and that a failing 3D block is rewritten whole (decoding rules,
       Status of a 3D block).
     - top_3d_maps (status maps of failing 3D blocks checked against the
       model)
