Microarchitecture
=================

The decoder is a ring of three block buffers passed between four units. The
input unit loads a block into the buffer in the LOAD role, the sixteen
engines decode the buffer in the DECODE role under the iteration scheduler
and the convergence controller, and the output unit unloads the buffer in
the UNLOAD role. The encoder and the register block sit beside the decoder
and share only the clock, the reset and the APB slave.

.. code-block:: text

                      +--------------------- APB ---------------------+
                      |                                               |
                 +----v-----+   descriptors   +-------------------+   |
                 | vx_apb_  |---------------->| vx_job_queue (x2) |   |
                 |   regs   |<--+             +----+----------+---+   |
                 +----------+   | status,          |          |       |
                                | counts           |          |       |
   LLR in   +----------------+  |   +--------------v--+       |       |
  --------->| vx_input_      |--+   | vx_iteration_   |       |       |
            |   formatter    |----->|   scheduler     |       |       |
            +-------+--------+ ring +---+-------+-----+       |       |
                    |                   |       |             |       |
                    | load       decode |       | half-iter   |       |
            +-------v-------------------v--+  +-v----------+  |       |
            |        vx_soft_array         |  | vx_converg-|  |       |
            |  LLR, decision x3, ext x2    |  |  ence_ctrl |  |       |
            +---+--------------^-----------+  +-^----------+  |       |
                | regions      | regions        | reports,    |       |
            +---v--------------+---+            | enables     |       |
            |  vx_engine x16       |------------+             |       |
            +----------------------+                          |       |
                | unload                                      |       |
            +---v-------------+   decoded out                 |       |
            | vx_output_unit  |----------->                   |       |
            +-----------------+                               |       |
   encoder in  +----------------------+  encoder out          |       |
  ------------>| vx_product_encoder   |<----------------------+       |
               +----------------------+------------>                  |

Buffer ring
-----------

The scheduler keeps the state of the three buffers (free, loading, loaded,
decoding, decoded, unloading) and three ring pointers in vx_scheduler_ring.
Each unit takes the buffers in ring order 0, 1, 2, 0, so blocks leave in the
order in which they were loaded, on the decoded output and on the return
output alike.

.. list-table::
   :header-rows: 1

   * - signal
     - from
     - meaning
   * - load_ready, load_buffer
     - scheduler
     - the next buffer in ring order is free. While a block loads,
       load_ready tells whether the buffer after load_buffer is free
   * - load_start
     - input unit
     - a block has started loading into load_buffer, asserted with its first
       array write
   * - load_done, load_info
     - input unit
     - the block is loaded, with its descriptor and load results
       (vx_pkg::load_info_t)
   * - unload_ready, unload_buffer, unload_desc, unload_status
     - scheduler
     - the next buffer in ring order is decoded, with its descriptor and
       status record
   * - unload_done
     - output unit
     - the last status beat has been sent

Every signal of the ring is driven by a flop or by logic on flops, and no
unit passes a ring input combinationally to a ring output. A buffer records
load_info in every cycle in which it is loading and block_status in every
cycle in which it is decoding, and keeps the values of the cycle in which it
leaves that state. That is the cycle of load_done, the cycle of block_done
or, for a block with a return frame, the last cycle of its return pass. The
controller holds block_status from block_done until the stop decision of
the next block, so the record is that of block_done in every case.

The input unit registers load_ready, so load_ready looks ahead while a
block loads. The input unit starts the next block only after load_done, when
load_buffer has moved on to the buffer that load_ready described, so it can
start that block in the cycle after load_done. A buffer released by
unload_done raises load_ready at the next edge, and the input unit sees it
one cycle later.

unload_desc and unload_status are registered in the scheduler.
unload_ready is registered as well. It rises one cycle after the buffer at
unload_buffer becomes decoded and falls in the cycle after unload_done, so
the descriptor and the status record are those of unload_buffer in every
cycle in which unload_ready is high, and they hold until unload_done. The
output unit can therefore start a block one cycle after the block is decoded
at the earliest, and in the second cycle after the unload_done of the block
before it.

The return unit takes the same buffer through return_ready and
return_done, given under Return path. A decoded buffer is freed, and
unload_buffer moves on, once both units are done with it. unload_done and
return_done can come in either order or in the same cycle, and the
scheduler keeps a flag for the one seen first until the other arrives.
Neither ready rises again before the buffer is freed, so neither unit sees
the next block early. A block without a frame is freed by unload_done
alone, in the same cycle as without the return path.

Input unit
----------

vx_input_formatter takes one LLR beat per cycle, converts its sixteen lanes
(saturation, erasure to zero, hard decision) and writes them into the load
port of the soft array one cycle later. A short block is completed with
erased beats at one beat per cycle while s_llr_tready is low. The load
checks in vx_formatter_checks follow the array writes and work out the load
results of the block while it arrives. The row and column syndrome
accumulators are placed in vx_formatter_syndromes, and the erasure counts
with the dead row pass in vx_formatter_erasures.

A block has n_c' lines of ceil(n_r'/16) beats, and every line starts on a
new beat. Line i is row (offset + stride i) mod n_c'. The register block
has already reduced the offset and the stride of a queued descriptor below
n_c', which an assertion checks when the descriptor is taken. At the end of
each line the row is stepped by an addition and at most one subtraction of
n_c'. While the unit waits for a block, it registers the
stride, n_c', the last row and the last beat of a line from the head
descriptor in every cycle, so they hold the popped descriptor after the
start beat. Every line has at least two beats, so the start beat never ends
a line and the line and block ends depend on registers only.

When n_r'/8 is odd, the last beat of a line holds eight positions. Lanes 8
to 15 of that beat are cleared before the array write and the checks, with
their erasure flags, so they are not counted as erasures and do not change
any syndrome, parity or erasure mask. The framing checks count the beats of
the shortened block (n_c' ceil(n_r'/16)), and the fill of a short block
erases only the lanes that lie inside a line.

.. list-table::
   :header-rows: 1

   * - array load port
     - content
   * - array_load_req.valid
     - one beat is written
   * - array_load_req.buffer
     - buffer in the LOAD role
   * - array_load_req.row_code
     - row code of the block
   * - array_load_req.row_short
     - row shortening of the block, in units of eight positions
   * - array_load_req.row
     - row of the beat, below n_c'
   * - array_load_req.beat
     - beat b of the line, which holds words 2b and 2b+1
   * - array_load_llr
     - sixteen LLRs, zero in ignored lanes
   * - array_load_hard
     - sixteen hard decisions, zero in ignored lanes

Word 2b of every beat lies inside the line. On the last beat of a line with
an odd word count, the array drops word 2b+1 itself, using
array_load_req.row_short.

.. list-table::
   :header-rows: 1

   * - load result
     - formed by
   * - row_valid
     - the syndromes and parity of each line, from its hard decisions, at
       the end of the line, one bit for each of the n_c' rows
   * - col_valid
     - syndrome and parity accumulators of all 256 columns, which take the
       sixteen columns of each beat, one bit for each of the n_r' columns
   * - erasure_count
     - the erased lanes of every beat, the fill included
   * - erasure_overload
     - the number of dead columns, as sixteen group counts and their sum,
       at the end of the pass, and 0 for a block without the pass
   * - dead_rows
     - the pass over the heavy rows, zero for a block without the pass
   * - dead_cols
     - e(c) for every column, counted in the pass and saturated at 7, zero
       for a block without the pass
   * - hint_framing, hint_mismatch
     - the state of the block's hint list at its resolution, zero for a
       block without hints
   * - hinted_count
     - the hinted lanes of every received beat whose erasure flag is clear,
       one count per beat

In a block without the row-only bit, bits of row_valid, col_valid,
dead_rows and dead_cols at and above n_c' or n_r' are 0. Position j of a
line takes X(j) = alpha^(n'-2-j). The row syndromes are summed beat by
beat with a step of alpha^16 (alpha^48 for S3), which does not depend on
n'. The half beat at the end of an odd line takes its own lane constants
and a step of alpha^8 (alpha^24), and lane 7 is its extension bit. Row r of
a column code shortened by s positions takes the constant of row r + s of
the parent's column table.

h(c) is counted for every column at the end of each heavy line and
saturated at 7, and the stuck columns are formed from it after the last
line. Each heavy line also writes its erasure mask, one 256-bit word, to a
single-port RAM at the address of its row.

The dead rows depend only on the stuck columns, so the dead rows and the
dead columns are found in one pass after the load. Every dead column is
stuck, so the pass runs only when at least d_r columns are stuck. It takes
one row per cycle in five stages:

.. list-table::
   :header-rows: 1

   * - stage
     - work
   * - read
     - the mask of the row is read if the row is heavy
   * - count
     - the erasures of the mask in stuck columns, as sixteen group counts
   * - sum
     - the sum of the group counts, and the row is dead when the row is
       heavy and the sum is at least d_r
   * - add
     - the mask of a dead row is added to e(c) of every column
   * - columns
     - after the last row, a column is dead when e(c) is at least d_c, and
       the dead columns are counted in sixteen groups and summed in the
       next cycle

The block is in erasure overload when at least d_r columns are dead. The
dead rows of a block that is not in overload are left in dead_rows, and the
convergence controller takes dead_rows and dead_cols into the failing maps
only with erasure_overload. The heavy, stuck and dead rules count over the
n_c' rows and n_r' columns of the block, with d_r and d_c of the parent
codes, and the pass takes n_c' rows. load_done follows the last array write
by 5 cycles, or by n_c' + 10 cycles when the pass runs. The unit takes the
next block only after load_done, so s_llr_tready stays low for 6 cycles
after the last beat of a block, or for n_c' + 11 cycles with the pass
(227 cycles for n_c' = 216).

The start of a block is armed one edge ahead. The unit is armed in a cycle
when, in the cycle before, it was about to wait for a block, desc_valid and
load_ready were high and no block started. s_llr_tready is high while the
unit is armed and holds no beat, or while a block is in progress. A block
starts at the next beat with s_llr_tuser set, or at once from a beat held
after a cut block. desc_pop is asserted in the cycle of the start beat and
depends only on flops, s_llr_tvalid and s_llr_tuser. It is one gate after
the two stream inputs, and the rest of the unit reads them through one gate
each (a beat taken, a marked beat taken), because the path from the stream
to the job queue has the least time of the unit. s_llr_tready is driven by
a flop. The beat that cuts a block is captured in every cycle of a block
rather than by the cut itself, for the same reason. load_start follows one
cycle later, with the first array write. s_llr_tready therefore rises one
cycle after desc_valid and load_ready are both high. After load_done,
load_ready has already looked ahead, so the hold after a block is the one
given in the interface description.

Hint lists
~~~~~~~~~~

vx_formatter_hint_intake takes the hint lists and holds the record table,
and vx_formatter_hint_masks forms the lane mask of each beat from it. A
list is taken only while the unit waits for a block's start and the head
descriptor, with desc_valid high, enables hints. s_hint_tready is driven by
a flop and is high in those cycles until the list is resolved, so it is low
in reset, for blocks without hints and while a block loads. While a header
is sought, beats without s_hint_tuser are taken and dropped.

The tag of a header is compared with desc.tag. After a match the records are
written into a table of eight entries in arrival order, and the records
after the eighth are taken and dropped. A header that does not match, and a
marked beat that cuts a list, is kept in the unit with its count and
s_hint_tlast. The port then stays stalled, and the kept header is compared
in the first cycle in which the unit waits for a later block with hints.
Because a list is taken only while the unit waits, a header that cuts a
list is never compared before the block of that list has loaded. The table
is cleared at load_done, so a block without hints, or whose header did not
match, finds it empty.

.. list-table::
   :header-rows: 1

   * - event
     - resolution of the list
   * - header matches, count 0
     - at the header, hint framing error unless it carries s_hint_tlast
   * - header matches, count 1 to 15
     - at the last counted record. A count above 8, an s_hint_tlast before
       that record or none on it sets the hint framing error
   * - header does not match
     - at the header or at the comparison of the kept header, with the
       mismatch flag and no records
   * - marked beat before the last counted record
     - at that beat, with the records taken so far and the hint framing
       error

The resolution flag is set at the edge after the beat or comparison that
resolves the list and is cleared with load_start. The arming condition
takes it beside desc_valid and load_ready (a block with hints needs the
flag), away from the stream inputs, so the paths from s_llr_tvalid and
s_llr_tuser to desc_pop and to the flop of s_llr_tready are those of a unit
without hints. s_llr_tready can rise in the second cycle after the beat
that resolves the list. The framing and mismatch flags hold from the
resolution until the next list, which is taken after load_done, and reach
load_info gated by the hint enable of the block.

The mask of the next beat is formed one beat ahead, so that a beat that
transfers finds its mask in a flop and the lane conversion gains one OR
(erased lanes) and one AND (hinted lanes). The counters of the next beat
follow the table below. They rest on beat 1 of line 0 between blocks, and
the start beat moves them on to beat 2.

.. list-table::
   :header-rows: 1

   * - counter
     - step
   * - beat
     - beat of the line, to 0 after the last beat of a line
   * - track
     - line i mod T, stepped at the end of each line and back to 0 after
       T - 1
   * - base
     - (i div T) n_r', which gains n_r' when the track returns to 0
   * - L0
     - L of lane 0, 16 more on every beat and the base at a new line

For every valid record the differences first - L0 and last - L0, taken as
17-bit signed numbers, are clamped to lanes 0 to 15 and give a 16-bit lane
mask, which is kept when the record's mask bit of the track is set. The
masks of the eight records are ORed, lanes 8 to 15 of the last beat of an
odd line are cleared, and the result is registered. While the unit waits
and the start is not armed, the register takes the mask of beat 0 (L0 and
track 0) in every cycle instead. That mask needs no subtraction and is
formed beside the other, so the decode of the intake state stays off the
subtractors. At least one such cycle follows the resolution of a list, so
the start beat finds the mask of the final table. The mask register and
the counters are cleared while a block finishes, so a block armed at once
after load_done starts with an empty mask. n_r', T and the last beat of a
line are registered from the head descriptor in every cycle between blocks,
also while a block finishes, because a block without hints can start in
the first cycle of the wait and the counters step on its start beat.

A lane of the mask is erased exactly as a flagged lane, and so counts in
the erasure count and in the heavy, stuck and dead rules through the
erasure lanes of the checks. Hinted lanes whose erasure flag is clear are
registered with the array write for the beats that arrive on the port, not
the fill, and counted into hinted_count, which is final before load_done.
Loading takes the same cycles with and without hints.

Row-only blocks
~~~~~~~~~~~~~~~

A descriptor with row_only set loads a frame of m lines, where m is the
number of rows listed in row_map. Frame line i is written to the i-th
listed row in increasing row order, and the stride and the offset are not
used. Only the listed rows are written, so every other word of the buffer
keeps the data of an earlier block. The register block refuses an empty map
and a map bit at or above n_c', which assertions check when the descriptor
is taken, in place of the checks of the stride and the offset.

vx_formatter_row_pick works on the row map of the unit's descriptor
register, which is the only copy of the map in the unit. Unlike the other
fields, which are taken at the start beat, the map follows desc.row_map in
every cycle between blocks, from the cycle of load_done on, and holds the
popped map from the start beat until load_done. The checks and load_info
therefore see the map of the block until load_done, and the map register is
enabled by the intake state and load_done, not by the stream. From load_done
to the next start beat, load_info.desc.row_map shows the head's map, which
no unit reads, because a buffer records load_info only while it loads.

The rows still to come are the listed rows above row_q, the row of the
current line. The next of them is found in two stages of sixteen bits. The
group stage finds the lowest of the sixteen groups of sixteen rows that
holds such a row and registers the group number, its sixteen bits and
whether any row is left. The row stage takes the lowest of the registered
bits, and the row is written to row_q at the end of the line in place of the
stepped row. No register of the pick is enabled by the stream, so the pick
adds no load to s_llr_tvalid and s_llr_tuser.

For the start beat both stages work on the map register within one cycle,
because a block can start one edge after its descriptor reaches the head.
The first row is the lowest bit of the map. Line 0 can end one cycle after
the start beat, before the group stage has seen its row in row_q. Between
blocks the group stage therefore registers the map without its first row,
which is the rest of the first group or, when that is empty, the second
group. In a block it follows row_q with one cycle of delay, and every later
line ends at least two cycles after the one before it, so the registers are
current at the end of every line.

The last line of the frame is the line at whose end the group stage finds
no row left, so block_last comes from that flop, without a count of the
map. The framing rules apply to m lines of ceil(n_r'/16) beats. A short
frame is completed with erased lines of the remaining listed rows, and
beats after the last line are dropped up to the next s_llr_tuser. Hints
count i over the lines of the frame, which is what the mask counters do in
every block.

The row checks run as in other blocks, with write_row_q naming the listed
row. The column side of the checks is off while the block loads and while
its checks run. The column syndrome accumulators, the erasure bitmap of the
line, h(c), the stuck columns and their group counts keep their values.
Heavy lines write no erasure mask into the mask RAM, and the dead row pass,
its only reader, never starts. The enables take row_only from the descriptor
register of the block, not from the stream, so no path from s_llr_tvalid or
s_llr_tuser grows. A row-only block has no depth code, and the 3D syndromes
and the 3D pass are idle as well. Assertions at the end of
vx_formatter_syndromes, vx_formatter_erasures and vx_formatter_checks check
that none of these is enabled or changes in a row-only block, and a cover
point records a row-only block that reaches load_done with all of them idle.
The load results are formed as before, with col_valid, dead_cols and
erasure_overload forced for the block, and are the following.

.. list-table::
   :header-rows: 1

   * - load result
     - row-only block
   * - row_valid
     - the check of each listed row at the end of its line, and 1 for every
       row that is not listed, at and above n_c' included
   * - col_valid
     - all ones
   * - erasure_count
     - the erased lanes of every beat of the frame, the fill included
   * - erasure_overload, dead_cols
     - 0
   * - dead_rows
     - the listed rows that hold at least d_r erasures, taken from the
       heavy rows after the last line
   * - framing_error, hint_framing, hint_mismatch, hinted_count
     - as in other blocks

A row-only block loads at one beat per cycle like any other block of m
lines. It can start one cycle after desc_valid and load_ready are both
high, and s_llr_tready stays low for 6 cycles after its last beat, because
the pass never runs.

Three-dimensional blocks
~~~~~~~~~~~~~~~~~~~~~~~~

A 3D block arrives as n_d' n_c' lines. At the end of each line
vx_formatter_position steps the row by the reduced stride with at most one
subtraction of n_c', adds the carry and the plane quotient of the stride to
the plane with at most one subtraction of n_d', and steps the flat row by the
whole stride with at most one subtraction of n_d' n_c'. The load port carries
the flat row and the plane. A 3D stride and offset lie below 256, so the
whole stride, the offset and n_d' n_c' are formed from small products of
word counts while the unit waits for the block.

Row syndromes are formed per line as for a 2D block. The syndromes of the
columns (z, c) are kept in words (z, b) and those of the depth lines (r, c)
in words (r, b), where b is the beat of the line. A word holds S1 and the
parity of sixteen lines and a count of the lines added. Each beat reads its
two words and writes them back in the next cycle (vx_formatter_rmw_file). A
word read in the cycle that writes it is taken from a forwarding register,
and a word not written since the block started reads as zero, so no file is
cleared. A word is checked when its count reaches n_c' or n_d'. The failing
counts, the column projection and the plane map are complete three cycles
after the last beat.

vx_formatter_peel writes the erasure mask of every flat row into a RAM. It
adds the mask of every heavy row to the counters h of its plane and of its
row, and a counter that reaches the distance adds to the stuck count. When at
least d_r columns and d_r depth lines are stuck, a pass reads one flat row
per cycle with the h words of its plane and its row, marks the row dead and
adds the mask of a dead row to the counters e in the same way. Dead columns
and dead depth lines are counted as their counters reach the distance, so
the overload check needs no scan. The load hold is 6 cycles without the pass
and n_d' n_c' + 11 cycles with it.

.. list-table::
   :header-rows: 1

   * - store
     - words x bits
     - address
   * - column syndromes
     - 256 x 135
     - plane, beat
   * - depth-line syndromes
     - 256 x 135
     - row, beat
   * - h of columns, h of depth lines
     - 64 x 192 each
     - plane, row
   * - e of columns, e of depth lines
     - 64 x 192 each
     - plane, row
   * - erasure masks (RAM)
     - 2048 x 64
     - flat row

Soft array
----------

Each store has sixteen banks of single-port RAM behind vx_ram_sp. Word j of
row r lies in bank (r + 8j) mod 16 at address (r div 16)(n_r'/8) + j, where
n_r' is the row length after shortening. The base (r div 16)(n_r'/8) is
read from a constant table of code, shortening and row block, built with
vx_pkg::line_words, so the request path holds no multiplier. The array has
five ports. The load port works on the buffer in the LOAD role, the decode
and pass ports on the buffer in the DECODE role, and the unload and return
ports on the buffer in the UNLOAD role. Assertions check that the three
roles name different buffers.

* The load port writes one input beat per cycle, which is positions 16b to
  16b+15 of one row, as words 2b and 2b+1 of the LLR and decision stores.
  When n_r'/8 is odd, the last beat of a row holds word 2b only, and its
  lanes 8 to 15 are not written.
* The decode port reads a region of LLRs and extrinsics and writes a region
  of extrinsics and decisions in the same cycle. A row region (column = 0)
  of group g and step s is rows 16g to 16g+15, word s, and engine e takes
  row 16g+e. A column region (column = 1) is rows 8s to 8s+7, words 2g and
  2g+1, and engine e takes the eight values of column 16g+e. Read data
  appears ARRAY_READ_LATENCY (5) cycles after the request. The extrinsic
  read is disabled in half-iteration 0, where the array returns zero without
  reading the RAM, and the extrinsic write is disabled in the last
  half-iteration that the descriptor allows.
* The pass port takes one row region per cycle. The array reads the extrinsic
  copies that pass_req.ext_copies selects, adds the two values of each
  position, saturates the sum to -31..31 and writes it into the LLR store at
  the same region. A copy that is not selected is not read and counts as zero.
  Copy 1 is selected only together with copy 0. The write reaches the RAM
  ARRAY_PASS_LATENCY (7) cycles after the request.
* The unload port reads sixteen decisions of one row per cycle, which appear
  ARRAY_UNLOAD_LATENCY (4) cycles after the request. The last beat of a row
  with an odd word count reads word 2b only and returns zero in bits 8 to
  15.
* The return port reads sixteen LLRs of one row per cycle from the LLR
  store, which appear ARRAY_RETURN_LATENCY (4) cycles after the request.
  Lane k of beat b is position 16b+k. The last beat of a row with an odd
  word count reads word 2b only and returns zero in lanes 8 to 15.

Each port takes the code and the shortening of the rows of its own block.
The load, unload and return requests carry them, and the decode_shape port
gives those of the buffer in the DECODE role together with its column code
and shortening, which tell the array where the last row group ends. The
read, write and pass ports use that shape.

.. list-table::
   :header-rows: 1

   * - fields
     - from
     - meaning
   * - load_req.row_code, load_req.row_short
     - input unit
     - row code and row shortening of the block being loaded
   * - decode_shape.row_code, decode_shape.row_short
     - scheduler
     - row code and row shortening of the block being decoded
   * - decode_shape.col_code, decode_shape.col_short
     - scheduler
     - column code and column shortening of the block being decoded
   * - unload_req.row_code, unload_req.row_short
     - output unit
     - row code and row shortening of the block being unloaded
   * - return_req.row_code, return_req.row_short
     - return unit
     - row code and row shortening of the block being returned

A half-iteration over L lines that is an odd multiple of 8 ends with a
half-empty group of eight lines. Such a region requests only the eight
banks of the lines that exist, which are banks 0 to 7 on even steps and 8 to
15 on odd steps, on every store and for reads, writes and the return pass
alike. A row region
of group g is half-empty when n_c'/8 is odd and 16g + 8 = n_c', and a column
region when n_r'/8 is odd and 16g + 8 = n_r'. The words that are left out
would otherwise alias live words. With n_r' = 248, word 31 of row 3 would be
bank 11 at address 31, which is word 0 of row 27. The index of the
half-empty group of each kind is decoded from the block shape into a
register behind the port registers, so the shape must reach the decode port
at least two cycles before the first region of the block. The scheduler
holds the shape from block_start, and an assertion checks the rule.

Every input of the array, write data included, is registered at the port
without an enable, and the array works only from these port registers. A
path from another unit therefore ends at the first register of the array.
Because every request is delayed by the same cycle, loads, region reads,
region writes, unload reads and return reads reach the banks in the order in
which they were issued, and the ordering rules that the buffer ring and the
schedule keep at the ports hold at the banks as well. The return pass is
the exception, because it reads one cycle later than a region read. This is
safe because no region request of the buffer is in flight while its pass
runs, which is checked by assertion.

The read pipeline has the following stages. The unload and return data
leave from the first output register, so they have one stage less than the
decode read.

.. list-table::
   :header-rows: 1

   * - cycle after the request
     - stage
   * - 1
     - port registers
   * - 2
     - bank registers, which drive the RAM
   * - 3
     - RAM read data
   * - 4
     - first output register, after the lane gather (unload and return data)
   * - 5
     - second output register (decode read data)

The second output register has no enable and repeats the first one cycle
later, so layout can place it between the array and each engine without a
select net that spans the engines.

The return pass carries its request, its buffer and the row shape of its
block from the port register to the write, and has the following stages.
Its request register lands the write exactly ARRAY_PASS_LATENCY cycles
after the request, which the scheduler counts on.

.. list-table::
   :header-rows: 1

   * - cycle after the request
     - stage
   * - 1
     - port registers
   * - 2
     - pass request register, which addresses the extrinsic copies
   * - 3
     - bank registers of the extrinsic copies
   * - 4
     - RAM read data
   * - 5
     - copy register, with an unselected copy cleared
   * - 6
     - sum register, after the saturated addition, which addresses the LLR
       store
   * - 7
     - bank registers of the LLR store, whose write reaches the RAM

Every bank takes its enable, address and write data from registers placed
beside it, loaded with the request decoded from the port registers, so each
access, read or write, reaches the RAM two cycles after the port request
and no request net drives a wide fan-out. A bank is requested only when a
port addresses it, so banks that are not addressed are not clocked. The
requests of each store are the following, each formed in the cycle in which
the port request is held in the port registers.

.. list-table::
   :header-rows: 1

   * - store
     - bank b is requested in a cycle with
   * - LLR, buffer k
     - a load beat into buffer k or a return beat from buffer k that
       addresses a word in bank b, or a region read or a pass write of
       buffer k that holds a line in bank b
   * - decision, buffer k
     - a load beat into buffer k or an unload beat from buffer k that
       addresses a word in bank b, or a region write of buffer k that holds
       a line in bank b
   * - extrinsic, copy c
     - a region read or write with the extrinsic enabled and copy c
       selected, or a pass read with copy c selected, that holds a line in
       bank b

A load, unload or return beat b of row r addresses the banks of words 2b
and 2b+1, which are r mod 16 and (r + 8) mod 16, or bank r mod 16 alone on
a single-word beat. A full region addresses every bank once. These requests
are checked by assertions, which also find the row and word of every
requested bank from its address. They must lie inside the block for a
region, a pass read and a pass write, and be a word of the beat's own row
for a load, unload or return beat. The beat ports do not see the column
shortening, so the row of a beat is not checked against n_c'. The
following rules are checked at the stores and the ports.

* Every bank of every store takes at most one access per cycle.
* No store is read and written in the same cycle, and no store is written
  by two ports in the same cycle, because its banks share one write flag
  and one selection of the write word.
* The unload and return ports name the same buffer when both are active,
  because both work on the buffer in the UNLOAD role. They use different
  stores of it.
* A pass request of a buffer is in flight until its write reaches the RAM,
  and a region request until its read data leaves the array. No region
  request meets a pass in flight of the same buffer, no pass request meets
  a region request in flight, and no return beat reads a buffer whose pass
  is in flight.

In
vx_array_bank_group, every bank's enable register and the enable pins of
its macros must be set in exactly the cycles that follow a request of that
bank, with the write, address and write data of that request. In
vx_ram_sp, exactly one row of macros is enabled with the wrapper's enable
and none without it.

Three-dimensional blocks
~~~~~~~~~~~~~~~~~~~~~~~~

Row r of plane z is flat row R = z n_c' + r, and word j of flat row R lies
in bank (R + 8j + psi(z)) mod 16 at address (R div 16)(n_r'/8) + j. The
plane rotation psi(z) is 2z mod 16, or 2(z div 2) mod 16 when n_c'/8 is
odd, so that a row block spanning planes 2k and 2k+1 keeps one rotation.
The load, unload and return requests carry R and z, and the beat map adds
psi(z) to R mod 16 to find the bank of word 2b. Their row base comes from
two constant tables of the row shape, one for row blocks 0 to 15 and one for
every sixteenth block, and one adder.

The decode port works from values of the block shape that are registered
once per block behind the port registers: the row bases of blocks 0 to 15
and of every sixteenth block, the word counts, a one-hot select for n_c'/8
of 5 to 8 and the half-group indices. A region map forms z n_c'/8 as 4z plus
z, 2z, 3z or 4z, adds the region's own rows and reads the row base from
these registers. Rows 8 to 15 of a row region on an odd plane of paired
planes lie in the next row block, and their banks add n_r'/8 to the address.
A depth region (planes 8t to 8t+7, rows 2g and 2g+1, word s) starts at row
block 4t n_c'/8 + g div 8, and the bank of plane 8t+k adds a word offset of
k n_c'/16 row blocks, with one block more for rows 8 to 15 of a block when
the plane is odd and planes are paired. These sixteen offsets are formed in
two register stages after the shape, which is safe because the first depth
region comes two half-iterations after block_start, and an assertion checks
that they have settled.

Each region map also gives the lane select the bank of the region's first
word, which is an even rotation. The read gather undoes that rotation in
steps of two banks and then applies the row, column or depth pattern. In a
depth region lane k of engine e takes lane e mod 8 of tile word 2k + e div 8,
or 2(4(k mod 2) + k div 2) + e div 8 when planes are paired, and the write
scatter applies the inverse. The rotation and the depth pattern are
multiplexers inside the existing stages, so ARRAY_READ_LATENCY stays 5,
ARRAY_PASS_LATENCY 7 and the unload and return latencies 4. The return pass
takes the row regions of every plane, carries the plane to its write and
maps both with the registered row bases, so the block shape must hold while
a pass is in flight, which an assertion checks.

Assertions check the registered row block of every region against a
reference taken from the flat row of its first line by the formula above.
The bank of the first word, the word order of the banks and the planes of a
depth region have no reference check, and every 3D test checks them only
through the data.

Decoding schedule
-----------------

In every half-iteration the scheduler sends line_start and line_cfg to the
engines once per slot of S = slot_cycles(code, s, p) = max(n'/8, 2^p)
cycles, where code, n' and s are those of the lines being decoded (the rows
in a row half-iteration, the columns in a column half-iteration). It reads
region (g, s) for s = 0 to n'/8 - 1 in the first n'/8 cycles of slot g, for
g = 0 to ceil(L/16) - 1, where L is the number of lines (n_c' rows or n_r'
columns). The scheduler raises line_start and engine_in_valid
ARRAY_READ_LATENCY cycles after the read of the same step, which is the
cycle in which the read data leaves the array. The engines return their
output engine_latency(S) cycles after each line start, and the scheduler
writes region (g, s) with the same step order. The writes start
ARRAY_READ_LATENCY + engine_latency(S) cycles after the first read of the
half-iteration, and an assertion checks that every region write coincides
with an output beat of engine 0 when engine 0 has a line in the region.
After the last write and the last report
of the half-iteration the scheduler signals half_end and waits for the
convergence controller's decision before it starts the next half-iteration
or ends the block. The load information of the decoding buffer reaches
the controller through a register (block_info), which holds it from
block_start until the buffer is released.

A half-iteration writes the extrinsic copy of its dimension (bit 0 of
write_req.ext_copies for rows and bit 1 for columns) unless it is the last
that the descriptor allows. With return_en set in the descriptor, the last
one writes its copy as well. The region reads, line starts and region
writes are sequenced by vx_scheduler_regions.

After block_done of a block whose status has return_frame set, the
scheduler runs the return pass described under Return path. The requests
start in the cycle after block_done and follow in consecutive cycles, in
the region order of a row half-iteration, and the buffer becomes decoded in
the cycle after the last pass write lands. The pass of a (256,239)-squared
block thus holds the DECODE role for 512 + ARRAY_PASS_LATENCY cycles more,
and the next block starts decoding only after that. A block without a frame
is released in the cycle of block_done.

line_start and engine_in_valid have one bit per engine (bit e to engine e),
and line_cfg is shared. line_cfg.shortening holds the shortening of the
lines being decoded. Each region request carries a line mask
(read_req.lines, write_req.lines), in which bit e is set when engine e has
a line in the region, and the array requests only the banks of those lines.
An engine without a line gets neither a line start nor an input beat in
that slot. It stays idle, so it produces no output beat and no report, and
its words are neither read nor written. When L/8 is odd, the last group
holds eight lines, and its mask holds engines 0 to 7, which take the group
as usual. The other groups of a block without a row map have all sixteen
bits set.

.. list-table::
   :header-rows: 1

   * - signal
     - width
     - meaning
   * - line_start
     - NUM_ENGINES
     - first input beat of a line, one bit per engine
   * - engine_in_valid
     - NUM_ENGINES
     - input beat, one bit per engine
   * - report_valid
     - NUM_ENGINES
     - line report. Every engine that was given a line reports once per
       line, and all of them in the same cycle. In a half-empty last group
       only bits 0 to 7 are set
   * - read_req.lines, write_req.lines
     - NUM_ENGINES
     - line mask of the region request, to the array
   * - decode_shape.row_short, decode_shape.col_code,
       decode_shape.col_short
     - SHORT_W, 2, SHORT_W
     - shortening and column code of the decoding buffer, to the array

The scheduler counts the cycles in which any engine reports, and ends the
half-iteration after one report per slot, which is ceil(L/16) reports in a
block without a row map. With both shortenings 0 every group is full, and
the schedule is that of the unshortened codes cycle for cycle.

Row-only blocks
~~~~~~~~~~~~~~~

A block whose descriptor sets row_only decodes the rows that its row map
lists and nothing else. The register block refuses such a descriptor with
more than one half-iteration, with the return enabled or with an empty map,
so the block runs one row half-iteration (half-iteration 0) or none. A
column half-iteration and a return pass never occur. The other words of the
buffer hold data of an earlier block and are left alone.

The half-iteration visits only the row groups g (rows 16g to 16g+15) that
hold a listed row, in increasing order. The scheduler forms a 16-bit
occupancy vector from the map, one bit per group, and sets the last slot to
the popcount of that vector minus one. The slot counters of the reads and
the writes count slots as in any half-iteration. Beside each of them a
group register takes the lowest group of the occupancy vector at the first
slot and, at the end of each slot, the lowest group above the current one,
which a priority encoder finds. Slot k of the half-iteration therefore
reads and writes the k-th visited group with the timing of any row group,
and a half-iteration over m visited groups is timed as one of m slots (see
the interface chapter, section Decoding rate). Without a row map all bits
of the vector are set, and the group registers follow the slot counters.

The line mask of a visited group is its sixteen bits of the map. It is
loaded into a register beside the group register at the start of the slot,
so the wide map stays off the array port. Only the engines of listed rows
take a line, and only the banks of listed rows are read and written. No
listed row lies at or past n_c', so the map needs no separate rule for a
half-empty last group. Half-iteration 0 reads no extrinsic, and with
a limit of 1 it is the last that the descriptor allows, so no extrinsic is
written either. Assertions at the end of vx_iteration_scheduler check that
no region of a row-only block requests a bank of an unlisted row or leaves
out a listed row of its group, that the groups are visited in increasing
order and all of them, and that no half-iteration other than
half-iteration 0 starts.

Three-dimensional blocks
~~~~~~~~~~~~~~~~~~~~~~~~

The scheduler keeps the dimension of the next half-iteration in a register,
which steps from rows to columns to depth lines and back to rows at each
half_end. A 2D block alternates rows and columns. An assertion checks the
register against vx_pkg::half_dim at every half_start. When the controller
decides to go on, the scheduler registers the settings of the half-iteration:
the code and shortening of its own lines for line_cfg, the slot
S = max(n'/8, 2^p) and the fixed latency, the n'/8 beats of a line and the
limits of a three-level slot nest (cycle in the slot, group, major index).

In a row or column half-iteration the major index is the plane, from 0 to
n_d' - 1 (plane 0 alone in a 2D block). The group runs over the ceil(n/16)
groups of that plane, where n is the length of the crossing lines, and the
beats of a slot are the words. When the crossing lines are an odd multiple of
eight, the last group of every plane gives lines to engines 0 to 7 only. In
a depth half-iteration the major index is the row pair, from 0 to
n_c'/2 - 1, and the group is the word, from 0 to n_r'/8 - 1. The beats of a
slot are sent as region.plane = 0 to n_d'/8 - 1, and every engine has a line.
The read counter issues slot k at k S. A second counter with the same nest
writes ARRAY_READ_LATENCY + engine_latency(S) cycles after the reads, and a
third counts the engine reports. The return pass uses the same nest over
planes, row groups and words, one request per cycle.

.. list-table:: Cycles of a 40 x 40 x 40 half-iteration, half_start to half_end
   :header-rows: 1

   * - p
     - rows, 120 slots
     - columns, 120 slots
     - depth lines, 100 slots
   * - 3 (S = 8)
     - 1,042
     - 1,042
     - 882
   * - 5 (S = 32)
     - 3,970
     - 3,970
     - 3,330

These figures are measured by the scheduler testbench (`make test`,
scheduler).

Convergence controller
----------------------

The controller receives block_start with the load information of the block
entering the DECODE role, half_start and half_end from the scheduler, every
engine report, and every region write of decisions. It accumulates the
syndromes and parity of each line of the other dimension from the written
decisions, eight accumulators per cycle. After block_start and after every
half_end it gives one decision: stop, or run the next half-iteration with p
or the reduced p. When it stops, it gives the status record of the block,
in which return_frame is set when the descriptor's return_en is set and
success is clear. The framing error, the erasure count and the three hint
fields (hint_framing, hint_mismatch and hinted_count) are copied from the
load information unchanged.

block_start is registered at the controller's input, and block_info is
taken one cycle after block_start. block_info must therefore hold its value
in that cycle, and the scheduler holds it through the DECODE role. In the
cycle in which the row and column maps of a new block are loaded, the
failing maps are formed from block_info directly, so the first decision of
a block comes five cycles after block_start.

The controller also counts the engine stage enables. The 64 enables are
registered at the input, their popcount is registered, and the count is
added to the block count and to the 64-bit global counter. An enable that
the engines show in cycle t is in the block count from cycle t + 3 and in
enable_count from cycle t + 4, because the low half of the global counter
is delayed by one cycle to line up with its high half. A stopped block is
done once no enable is left in the input register or the popcount, which
is enough because the engines raise no enable between a stop decision and
the next block.

Shortened blocks
~~~~~~~~~~~~~~~~

The controller takes both shortenings from block_info.desc and works in
shortened coordinates. A half-iteration over L lines has ceil(L/16) groups,
and L is also the length of the crossing lines, so the settings below serve
both the engine reports and the accumulators. They are registered at
half_start, except for the word counts and masks of the block.

.. list-table::
   :header-rows: 1

   * - register
     - value
   * - row_words, col_words
     - n_r'/8 and n_c'/8, taken from block_info already in the cycle of
       block_start (a_block_info_held requires it to be stable into the next
       cycle)
   * - row_mask, col_mask
     - ones for rows below n_c' and columns below n_r', formed per word of
       eight lines from the word counts
   * - cross_last_group
     - ceil(L/16) - 1
   * - cross_last_half
     - set when L/8 is odd, so that the last group holds lines for engines
       0 to 7 only

The validity vectors, the failing maps and the failing counts are masked
with row_mask and col_mask, so map bits at and above n' are 0. A region
write of a half-empty last group still carries sixteen engine lanes. The
lanes of engines 8 to 15 are cleared at the accumulator input, and the
extension position of the crossing lines is engine 7 of that group instead
of engine 15.

The accumulators keep the weights alpha^(15-e) of engine e and the factor
alpha^16 per group for every group, the half-empty one included. For a
crossing line of n' positions they then hold alpha^c S1 and alpha^3c S3
with c = 1, or c = 9 when the last group is half empty. The line is valid
when both are zero and its parity is even, which the constant factor does
not affect, so the map X(j) = alpha^(n'-2-j) needs no separate table.

In a half-empty last group only engines 0 to 7 assert report_valid. The
capture takes a cycle in which any bit of report_valid is set and clears
the codeword flag and the corrected count of every engine without a report,
so the lines past L never reach corrected_bits. Assertions check that the
reports of a group come from the engines of its lines inside the row or
column mask and from no others, that no region write falls outside the
groups and words of the block, and that no failing map bit is set outside
the block.

Row-only blocks
~~~~~~~~~~~~~~~

A row-only block is judged on its listed rows alone. The controller takes
row_only from block_info.desc in the cycle of block_start, with the word
counts, and forms the masks of the block from it.

.. list-table::
   :header-rows: 1

   * - register
     - value in a row-only block
   * - row_mask
     - the row map, masked to the rows below n_c'
   * - col_mask
     - zero, so column validity, column syndromes and column erasures do
       not count
   * - dead_rows
     - the dead rows of block_info, which the input unit sets for the
       listed rows holding at least d_r erasures
   * - row_groups
     - one bit per group of sixteen rows that holds a listed row

The dead rows of a row-only block are added to its invalid and failing
rows in each evaluation, because an erased row decodes to a codeword of
its own choosing. A dead listed row therefore fails whatever its report,
and it counts in the failing count. The decisions follow the rules of any
block. With early termination the block leaves after zero half-iterations
when no listed row is invalid at load and none is dead, and otherwise it
runs the row half-iteration when its limit is 1. The limit then stops it.

The reports of the half-iteration arrive in the order of the visited
groups. report_group starts at the lowest group of row_groups and moves to
the next one after each report, found by a priority encoder like the
scheduler's, so a report updates the row validity of the group that sent
it. The rows of a visited group that are not listed give no report and are
left out by row_mask.

The column accumulators are off in a row-only block, because no column is
judged. The controller drives accumulate of vx_convergence_syndrome from the
registered row_only, so the region writes of the half-iteration neither load
the accumulator input registers nor update an accumulator, and half_start
does not clear them. At the settle step col_valid keeps its load value instead of
taking the accumulator result. The write valids of the accumulator pipeline
still run, so busy, the settle step and the stop decision keep the cycles
they have with the accumulators on, and every output of the controller is
the same. The
accumulators keep the sums of the last block that used them until the next
half_start of a block without row_only clears them.

.. list-table::
   :header-rows: 1

   * - status field
     - row-only block
   * - success
     - 0
   * - row_only
     - 1
   * - rows_valid
     - set when the failing count is zero at the stop decision, which is
       when every listed row is a codeword after the half-iteration (or at
       load when none ran) and none is dead
   * - fail_row_map, fail_row_count
     - the listed rows that are invalid or dead
   * - fail_col_map, fail_col_count
     - 0
   * - erasure_overload
     - copied from block_info, where the input unit gives 0
   * - corrected_bits
     - the diff counts of the listed rows in the half-iteration, or 0
   * - half_iters
     - 0 or 1

The erasure count, the framing error, the hint fields and the enable count
are formed as for any block, and both new flags are 0 for all other
blocks. return_frame stays clear, because the return enable is refused with
row_only. Assertions at the end of vx_convergence_ctrl check that a
row-only block never reports success, that rows_valid matches its listed
rows and dead rows, that its column fields and overload flag are zero, that
its failing map holds all of its dead listed rows, and that it starts no
half-iteration other than half-iteration 0. Further assertions check that
col_valid changes only at the block start of a row-only block, that the
failing and invalid column maps of vx_convergence_maps are clear from the
cycle after the load, that the crossing-line stores stay idle, and, in
vx_convergence_syndrome, that no accumulator or accumulator input register
changes while accumulate is low.
Cover points record a row-only block that ran its half-iteration and
finished with col_valid at its load value, and a half-iteration whose last
write drained with accumulate low and the accumulators unchanged.

Three-dimensional blocks
~~~~~~~~~~~~~~~~~~~~~~~~

A 3D block keeps the syndrome S1 and the parity of every line of the two
dimensions that a half-iteration crosses in three banked stores
(vx_convergence_cube). Each store has sixteen 1R1W register-file banks behind
vx_regfile_1r1w. Row lines (z, r) lie in bank (R + psi(z)) mod 16 at address
R div 16, one 8-bit entry per line. Column lines (z, c) are kept in words of
eight columns in bank (z + 8j) mod 16 at address (z div 16) n_r'/8 + j, and
depth lines (r, c) in bank (r + 8j) mod 16 at address (r div 16) n_r'/8 + j,
the address form of the soft array. A row half-iteration then updates one
column word and sixteen depth words per cycle, a column half-iteration eight
row lines and sixteen depth words, and a depth half-iteration sixteen row
lines and eight column words, each bank at most once, which an assertion
checks.

Each store is as deep as the largest legal shape needs. Every line of a 3D
block is 32 to 64 positions long and the block holds at most 65,536
positions, so a block has at most 2,048 lines of each kind. The row store
uses all 128 words of a bank at n_d' n_c' = 2,048. A word store bank holds
ceil(n/16) n_r'/8 words, where n is n_d' for the column store and n_c' for
the depth store, and 18 words are reached by 48 x 32 x 40 (column store)
and 48 x 40 x 32 (depth store). Assertions in vx_convergence_cube_store
check that no update or pass read addresses a word past the depth.

.. list-table::
   :header-rows: 1

   * - store
     - lines per word
     - word (bits)
     - words per bank
     - bits
   * - row
     - 1
     - 8
     - 128
     - 16,384
   * - column
     - 8
     - 64
     - 18
     - 18,432
   * - depth
     - 8
     - 64
     - 18
     - 18,432

Every bank lies below the size at which vx_regfile_1r1w takes a macro by
itself, but the store sets the wrapper's USE_MACRO parameter, so each bank is
one 1R1W register file macro of the shape that the wrapper picks. The 48
macros take less area than the 53,248 bits in flip-flops would. The macro
reads one word and writes another in the same cycle with the read latency of
the flip-flop array, and a read of the word being written returns the old
word, so the schedule and the forwarding of the banks are those of the
flip-flop version.

.. list-table::
   :header-rows: 1

   * - store
     - macro
     - macros
     - words and bits used of each
   * - row
     - ``fakeregfile_128x64``
     - 16
     - 128 of 128, 8 of 64
   * - column
     - ``fakeregfile_64x64``
     - 16
     - 18 of 64, 64 of 64
   * - depth
     - ``fakeregfile_64x64``
     - 16
     - 18 of 64, 64 of 64

Each position is weighted by alpha^-pos, which differs from the weighting of
the code only by a constant factor, and the extension position enters the
parity alone. The first update of a word in a half-iteration overwrites it,
so the stores are never cleared. Each bank registers the valid, address,
data and fresh flag of its update for one cycle before it reads the word, to
keep the bank decode out of the read path, and an update one cycle after
another to the same word is forwarded. After the last write a pipelined pass reads the
crossed stores (vx_convergence_cube_pass), the word stores at consecutive
addresses from 0. It takes the longer of ceil(n_d' n_c'/16) cycles for the
row store and the word count of the word stores, plus five cycles, and yields the failing counts, the row and column
maps and the planes holding a failing line. The engine reports give the same
figures for the dimension just decoded (vx_convergence_reports). A 3D block
has converged when the failing rows, columns and depth lines add up to zero,
and that sum is also the pattern reduction count. After zero half-iterations
the counts and maps come from the load-time check, and in erasure overload
from the dead lines, with success cleared (vx_convergence_cube_verdict). The
2D failing maps are formed in vx_convergence_maps.

Product encoder
---------------

The encoder input stage packs the user data into a bit FIFO of 80 bits, from
which the row pass takes one chunk of up to sixteen bits per cycle and
writes the coded rows into one of two transposition buffers. The column
pass and then the output pass work on the other buffer. A buffer is taken
when a block starts at the input and freed when its output pass ends.

s_enc_tready is a flop. Its value for the next cycle is formed from the
next state of the input stage: between blocks it needs a queued descriptor
and a free buffer, and in every case room for a whole beat in the FIFO even
if the row pass takes nothing in that cycle. It is never high when the
stage cannot take a beat, and it rises one cycle after a descriptor is
queued or a buffer is freed. The start beat held back from a cut block is
taken under a second flop formed the same way, and s_enc_tready stays low
while that beat is held.

The transposition buffers have the layout of the soft array. Word j of row
r is placed in bank (r + 8j) mod 16 at address (r div 16)(n_r'/8) + j. The
row pass and the column pass keep the address of the first word of the
current row group in a register that is advanced by n_r'/8, and the output
pass forms it once per line from the upper four bits of the row, because
the interleave does not visit the rows in order. No pass requests a word
past n_r'/8 - 1 of a row or a row past n_c' - 1, because such an address
holds a word of the next row group.

A shortened line is coded as its parent line with the first 8s positions
set to zero (s is the shortening field of the descriptor). Leading zeros
leave the remainder of the division unchanged, so every pass uses the
divider and the parity tail of the parent code, and the row pass counts its
chunks in positions of the parent line. A row starts at chunk s div 2. When
s is odd, that chunk is a half chunk of eight user bits, which are placed in
the upper half of the chunk and write only its upper word. The row pass
loads the first chunk of the next block from the descriptor ring while it
waits and in the cycle that ends a block, so that blocks with different
shortenings can follow each other without a gap.

The column pass works on regions of eight rows and sixteen columns, one
word pair of every row. Column shortening removes whole regions, so the
read and write steps of a column group are those of the parent code less
the column shortening, and the last read step holds k_c mod 8 user rows as
in the parent code. Rows at or beyond k_c' are left out of the division and
are the only rows written. When n_r'/8 is odd, the last column group holds a
single word, and only the eight banks of that word are requested.

The output pass sends each line in ceil(n_r'/64) beats and reads one word
pair per cycle. Every beat takes four reads, and a read past the end of the
line requests no bank and returns zero bits, so every line starts on a new
beat and the bits past position n_r' - 1 are zero. Line i is row
(offset + stride i) mod n_c'. The stride and offset are masked to the parent
n_c at the start, as in an unshortened block, and the row is stepped by an
add and one conditional subtract of n_c'. For a shortened column code the
queued stride and offset must already be below n_c', which an assertion
checks.

The block length at the input is ceil(k_r' k_c'/64) beats. It is
multiplied out at the start beat from registers that hold k_r' and k_c' of
the head of the descriptor queue, to keep the multiply off the descriptor
port. Because s_enc_tready is a flop, a block start always has the same
descriptor at the head of the queue in the cycle before. In the same way,
the output pass forms the base address of its first row while it is idle,
from the descriptor of the back end, which does not change during the
column pass.

The decisions that steer wide parts of the encoder are taken from flops.
The take of the row pass selects the whole bit FIFO, so the row pass takes a
chunk when its buffer is filling and a registered flag shows that the FIFO
holds the chunk's need. The flag is formed in the cycle before from the next
FIFO level and the next need, and an assertion checks it against the FIFO
level. The row pass and the back end read their descriptors from flops that
are loaded with the next state of the buffer ring, so the ring's pointers
select no descriptor within the cycle. The column pass registers its
geometry while it is idle, and the end of its last group, which starts the
output pass, is decided from those registers.

The divider forms each bit of the new remainder as the parity of a fixed set
of remainder and data bits. Because the division is linear, the sets are
derived at elaboration from the bitwise division of single bits. The row
pass's loop through its remainder is therefore a few XOR levels deep, where
the bitwise form gave a chain of about fifteen.

The passes take the cycles below per block. The back end runs the column
pass and then the output pass, and the row pass of the next block overlaps
both. A (256,239)-squared block takes 4642 cycles between blocks in steady
state (make test-one T=encoder).

.. list-table::
   :header-rows: 1

   * - pass
     - cycles
   * - row pass
     - k_c' (n_r/16 - floor(s/2)) for a row shortening s, when the input
       keeps up
   * - column pass
     - ceil(n_r'/16) (ceil(k_c'/8) + 1 + n_c'/8 - floor(k_c'/8))
   * - output pass
     - 4 n_c' ceil(n_r'/64), with m_enc_tready high

Three-dimensional blocks
~~~~~~~~~~~~~~~~~~~~~~~~

A 3D block uses the same transposition buffers with its flat row
R = z n_c' + r in place of the row. Word j of flat row R is placed in bank
(R + 8j + psi(z)) mod 16 at address (R div 16)(n_r'/8) + j, as in the soft
array. The row pass codes the k_c' data rows of each of the k_d' data
planes. At the end of a plane it steps the flat row by n_c' - k_c' + 1,
which is below 16 for every column code of a 3D block, so the row base
advances at most once.

The column pass runs over the data planes in turn, with the groups and steps
of a 2D block in each plane and every bank turned by psi(z). The depth pass
follows on the same sixteen lane dividers and parity tails. It works on slots
of rows 2g and 2g + 1 by word j, group outer and word inner. Each step reads
planes 8t to 8t + 7 of the slot, one word from every bank, and lane 8q + c
divides depth line (2g + q, 8j + c). The words of plane 8t + k lie in banks
(o_k + 2g + 8j + q) mod 16, where o_k is 2k, or 8 (k mod 2 xor t mod 2) +
2 (k div 2) when n_c'/8 is odd, so the bank select is a rotation by 2g + 8j
followed by a fixed lane pattern. The address of plane 8t + k adds an offset
for k formed once per block, a row-pair term advanced with g,
t (n_c'/2)(n_r'/8), and j. The depth pass writes every row and column of the
parity planes k_d' to n_d' - 1. Its last read step also holds planes at or
beyond k_d' that this block has not written, so that step divides only
k_d' mod 8 planes (eight for (128,120)), as the column pass does with rows. A
slot takes n_d'/8 + 2 cycles for a (64,57) depth code and n_d'/8 + 1 for
(128,120) shortened by eight units, so the depth pass of a 40 x 40 x 40
block takes 700 cycles. The output pass starts when the depth pass ends.

The output pass walks the n_d' n_c' flat rows in interleave order and keeps
the plane, the row and the flat row. The row steps by the queued stride with
one conditional subtraction of n_c'. The plane steps by the queued plane
quotient plus the carry from the row, with one conditional subtraction of
n_d'. The flat row steps by the whole stride with one conditional subtraction
of n_d' n_c' and gives the row base, and the plane gives the bank rotation.
The first flat row, the whole stride and n_d' n_c' are multiplied out while
the pass is idle.

The input stage counts user bits one plane of k_c' k_r' bits at a time,
together with the number of planes left. A beat that ends a plane other than
the last carries its remaining bits into the next plane, so no product of
three lengths is formed. The start beat loads the whole plane, and the next
beat takes off two beats, because a subtraction after the start select does
not fit on the path from s_enc_tvalid.

Output unit
-----------

vx_output_unit takes the buffer in the UNLOAD role and reads the decisions
of rows 0 to k_c-1 from the unload port of the soft array, sixteen bits per
request. The read data are packed into 64-bit data beats, the status
beats follow, and every beat passes through an output FIFO of 16 beats
(CFG.out_fifo_depth). A request is issued only while the FIFO has room for
it and for every request still in the read pipeline.

unload_done and status_sent are asserted together, in the cycle after the
last status beat transfers. For a block with a return frame the return unit
reads the same buffer meanwhile, and the buffer is freed only when it has
sent the frame as well. sent_status carries the status record that was
taken with the descriptor at the start of the unload, and it holds that
value until the next block starts. The register block relies on it being
stable in the cycle before status_sent.

Shortened blocks are unloaded as rows 0 to k_c'-1 of k_r' bits each, packed
row-major exactly as unshortened ones, in ceil(k_r' k_c'/64) data beats. The
geometry is registered with the descriptor at the start of the unload.

.. list-table::
   :header-rows: 1

   * - register
     - value
   * - last_row
     - k_c' - 1
   * - last_beat
     - (k_r' - 1) div 16, bits 7 to 4 of k_r' - 1
   * - last_beat_bits
     - ((k_r' - 1) mod 16) + 1, the bits kept from the last read of a row

The unload request carries the row shortening beside the row code, and the
array forms the row's word address from both.

.. list-table::
   :header-rows: 1

   * - field
     - direction
     - meaning
   * - array_unload_req.row_code
     - output
     - row code of the block
   * - array_unload_req.row_short
     - output
     - row shortening of the block (short_t), held through the unload

When n_r'/8 is odd, a read of beat b with 2b + 1 = n_r'/8 returns word 2b
only and lanes 8 to 15 are zero. Only the (64,57) parent reaches that beat
with data, because its k_r' - 1 = n_r' - 8 falls in the last word, and
last_beat_bits is then 1. The packing keeps only last_beat_bits of the last
read of each row, so the zero lanes never enter the data. Assertions check
that every read lies below k_c' and n_r'/8 words, that a read of a half beat
keeps at most eight bits, and that the status maps are zero at and above
n'.

Row-only blocks
~~~~~~~~~~~~~~~

A block whose descriptor sets row_only is unloaded as the rows of its row
map that lie below k_c', in increasing row order. Each row gives its k_r'
data bits, and the rows are packed row-major from bit 0 of the first data
beat as in every other block, with the last data beat padded with zeros. A
map that lists m rows below k_c' therefore gives ceil(k_r' m / 64) data
beats, and the eleven status beats follow. For example, rows 3, 100, 238
and 250 of a (256,239)-squared block give three data rows of 239 bits, 717
bits in 12 data beats, and row 250 is never read. Only the words of the
listed data rows are requested from the unload port, because every other
row of the buffer still holds data of an earlier block. The interleave
plays no part in the unload, as in every other block.

The rows still to come are kept in a register of 256 bits. It loads
unload_desc.row_map in every idle cycle rather than at the start, which
keeps unload_ready off the enables of its flops. A row-only block passes
through UNLOAD_SEEK for one cycle after the start, in which the lowest
pending row is taken into row_q and cleared from the register. The next row
is taken in the same way in the cycle that issues the last read of a row.
When no pending row is left at or below last_row, the unit moves to
UNLOAD_FLUSH instead, so a listed parity row is never read. Every other
block goes from UNLOAD_IDLE to UNLOAD_READ and unloads cycle for cycle as
before, and a row-only block issues its first read one cycle later than it
would without the mode.

.. list-table::
   :header-rows: 1

   * - signal
     - value
   * - row_only_q
     - row_only of the descriptor, registered at the start
   * - pending_q
     - the listed rows not yet taken, one bit per shortened row
   * - next_row
     - the lowest row of pending_q
   * - more_rows
     - pending_q holds a row and next_row is at most last_row

The search for next_row is split in two stages so that it fits the cycle of
a row's last read. The group stage forms one bit for each group of 16 rows
(the OR of the group's bits) and selects the lowest group that holds a row,
and the row stage selects the lowest row within that group. The upper four
bits of next_row come from the group stage and the lower four from the row
stage.

m_dec_tuser[0] marks the first beat of every block. The flag behind it is
set at the start and cleared by the first beat pushed into the FIFO, data
or status. A map that lists only parity rows, with no row below k_c', goes
from UNLOAD_SEEK straight to UNLOAD_FLUSH, which pushes nothing from an
empty accumulator, so the block has no data beat and its first status beat
carries m_dec_tuser = 2'b11 (Design review, Row-only re-decode, R16). The
status record is sent as taken from the scheduler, with the row-only flag
in bit 26 and the rows-valid flag in bit 27 of status beat 0.

Further assertions check, for a row-only block, that every read lies on a
listed row. For every block they check that rows are read in increasing
order with the beats of a row one after another, that the number of rows
read and of data beats agree with the descriptor and its map, and that the
first-beat marker is on the first beat of the block. At the start they
check that the row-only flag of the status equals that of the descriptor,
that a row-only block has no success and that rows_valid is clear for every
other block.

Three-dimensional blocks
~~~~~~~~~~~~~~~~~~~~~~~~

For a 3D block the output unit reads the data rows plane by plane, rows 0 to
k_c' - 1 of planes 0 to k_d' - 1, and packs their k_r' bits as for a 2D
block, so user bit u = (z k_c' + r) k_r' + c. The flat row steps by one
inside a plane and by n_c' - k_c' + 1 from the last data row of a plane to
row 0 of the next, so the request path forms no product. Every request
carries the plane and the column code and shortening, from which the array
forms the plane rotation. After the flush the unit sends
vx_pkg::status_beat_count(depth) status beats, twelve for a 3D block with the
plane map in beat 11, and tlast is set on the last. The bit packing is done
in vx_output_packer and the row search of row-only blocks in
vx_output_row_seek. vx_read_pipeline registers the plane of a read with its
row and beat.

Return path
-----------

A block whose status has return_frame set is returned to the read channel in
two steps. The return pass writes the return values into the block's own
LLR store while the buffer is still in the DECODE role, and the return unit
sends them from the UNLOAD role in channel order.

The controller sets return_frame in block_status when the descriptor's
return_en is set and success is clear. With return_en set, the scheduler
keeps the extrinsic write (a bit of write_req.ext_copies) in the last
half-iteration that the descriptor allows, so both extrinsic copies hold
the extrinsics of the last two half-iterations run. Row half-iterations
write copy 0 and column half-iterations copy 1.

After block_done of a block with return_frame set, the scheduler runs the
return pass before it marks the buffer decoded. It issues one row region
per cycle on the pass port, group by group and word by word over the
block, ceil(n_c'/16) n_r'/8 requests in all. pass_req.ext_copies has bit 0
set when one or more half-iterations ran and bit 1 when two or more ran. The
array reads the selected copies of the region, adds the two values of each
position (an unselected copy counts as zero and its banks are not enabled),
saturates the sum to -31..31 and writes it into the LLR store of
decode_shape.buffer at the same region ARRAY_PASS_LATENCY cycles after the
request. A half-empty last row group requests only the banks of the rows
that exist, as for a decode row region. The scheduler marks the buffer
decoded, and lets the next block start decoding, only after the last write
of the pass has landed. No engine is enabled during the pass, and the
decode read and write ports are idle, so every bank still takes at most one
access per cycle. The LLR store of a buffer is written by the pass only
after the buffer's decoding has ended, which the scheduler asserts.

.. list-table::
   :header-rows: 1

   * - signal
     - from
     - meaning
   * - pass_req.valid
     - scheduler
     - a return pass request of one row region of decode_shape.buffer
   * - pass_req.region
     - scheduler
     - the region, with column = 0
   * - pass_req.ext_copies
     - scheduler
     - bit c set: extrinsic copy c is read, otherwise it counts as zero
   * - pass_req.lines
     - scheduler
     - all ones

In the UNLOAD role the output unit and the return unit work on the same
buffer independently. The output unit reads the decision store through the
unload port and the return unit reads the LLR store through the return
port, which has the same request fields and returns sixteen LLRs of one row
ARRAY_RETURN_LATENCY cycles after the request. The last beat of a row with
an odd word count reads word 2b only and returns zero in lanes 8 to 15.

The scheduler raises return_ready, registered, one cycle after the buffer
at unload_buffer becomes decoded when its status has return_frame set, and
lowers it in the cycle after return_done. The return unit takes the
interleave and the codes from unload_desc, sends the frame and pulses
return_done in the cycle in which the last beat of the frame transfers.
The buffer becomes free when unload_done and, for a block with a frame,
return_done have both been seen. unload_ready falls in the cycle after
unload_done and stays low while the buffer waits for its frame. return_done
also tells the register block to count the frame in STAT_RETURNED.

.. list-table::
   :header-rows: 1

   * - signal
     - from
     - meaning
   * - return_ready
     - scheduler
     - the buffer at unload_buffer is decoded and its frame is not yet sent
   * - return_done
     - return unit
     - the last beat of the frame has been sent
   * - array_return_req
     - return unit
     - return port request (line_req_t), as on the unload port
   * - array_return_data
     - soft array
     - sixteen 6-bit LLRs of the requested beat

Return unit
-----------

vx_return_unit starts a frame when return_ready is high and it is idle. It
takes the buffer, the codes, the shortenings and the interleave from
unload_buffer and unload_desc in that cycle, and reads the LLR store of the
buffer through the return port, one beat of sixteen values per request.
Lines are read in channel order and every line starts on a new beat. The
row of the next line is the current row plus the stride, less n_c' when the
sum reaches n_c'. One subtraction is enough because the stride and the
offset of a queued descriptor are below n_c', and the unit needs neither a
multiplier nor a divider. The following registers are loaded at the start
of a frame.

.. list-table::
   :header-rows: 1

   * - register
     - value
   * - rows_q
     - n_c'
   * - last_line_q
     - n_c' - 1
   * - last_beat_q
     - (n_r' - 1) div 16, bits 7 to 4 of n_r' - 1
   * - stride_q
     - stride of the descriptor
   * - row_q
     - offset of the descriptor, then the row of the current line

The frame is sent in four states.

.. list-table::
   :header-rows: 1

   * - state
     - action
   * - RETURN_IDLE
     - waits for return_ready
   * - RETURN_READ
     - issues one request per cycle while credit allows, beat by beat and
       line by line, up to beat last_beat_q of line last_line_q
   * - RETURN_DRAIN
     - waits until the last beat of the frame transfers
   * - RETURN_RELEASE
     - one cycle, in which return_ready falls

A request goes through the following stages. The sixteen lanes are widened
only after the FIFO, which therefore holds 6-bit values and saves a quarter
of its flops.

.. list-table::
   :header-rows: 1

   * - cycle
     - stage
   * - t
     - issue_req of vx_read_pipeline from row_q and beat_q, with the
       first-beat and last-beat flags as its token
   * - t + 1
     - request registered on the return port (array_return_req)
   * - t + 1 + ARRAY_RETURN_LATENCY
     - array_return_data, taken with the token into the capture register
   * - t + 2 + ARRAY_RETURN_LATENCY
     - capture register written into the output FIFO
   * - t + 3 + ARRAY_RETURN_LATENCY
     - beat on m_ret_tdata at the earliest

The output FIFO is a vx_sync_fifo of ARRAY_RETURN_LATENCY + 4 = 8 beats. A
request is issued only while the FIFO level plus the requests still in the
read pipeline and the capture register is below the depth, so every beat
finds room and no read is lost while m_ret_tready is low. With m_ret_tready
held high, the beat on the output, the six requests in the pipeline and the
request of the current cycle take the eight entries, so the frame leaves at
one beat per cycle. The credit adds up the valid bits of the pipeline stages
and needs no counter of its own.

Lane k of a beat leaves as bits 5:0 of the value, bit 5 repeated in bit 6
and zero in bit 7. The array returns zero in lanes 8 to 15 of the last beat
of a line with an odd word count, and the widening keeps them zero.
m_ret_tuser and m_ret_tlast are forced low while m_ret_tvalid is low,
because the FIFO storage has no reset.

return_done is the one output that does not come from a register. It is
m_ret_tvalid, m_ret_tready and m_ret_tlast together, because the frame
counts in the cycle of its last transfer, so m_ret_tready reaches the
scheduler and the register block through one gate. The constraints must
give m_ret_tready the input delay of a port of vx_tpc, because the input and
output budgets of two unit ports together exceed the cycle. After
return_done the unit waits in RETURN_RELEASE for one cycle before it looks
at return_ready again, because return_ready falls only in the cycle after
return_done.

A reset empties the read pipeline and the FIFO, so a frame in flight is
abandoned without m_ret_tlast and m_ret_tvalid is low from the first cycle
of reset. Assertions check the AXI4-Stream rules on the output (m_ret_tvalid
held and the beat unchanged while stalled), that a beat is never pushed
into a full FIFO, that return_done comes only with return_ready and in
RETURN_DRAIN, that return_ready falls after return_done and holds with
unload_buffer through a frame, that every request lies below n_c' rows and
ceil(n_r'/16) beats, that every row is read exactly once, that a frame has
n_c' ceil(n_r'/16) beats with the first one marked, and that the array
returns zero in the upper lanes of a half beat and never -32.

Three-dimensional blocks
~~~~~~~~~~~~~~~~~~~~~~~~

The return unit holds the row r, the plane z and the flat row R of the
current line. At the end of a line r steps by the stride and carries into z
when it reaches n_c'. z steps by the plane quotient of the stride plus that
carry and wraps at n_d'. R steps by the stride as pushed and wraps at
n_d' n_c' by its own comparison, and an assertion checks that the two wraps
agree. A 3D frame spends one setup cycle after its start, in which the
whole stride, the first flat row and n_d' n_c' are formed by shifts and adds
of n_c' from registered values. A 2D block is one plane with zero plane
quotients, skips the setup cycle and keeps its released timing.

Descriptor queues
-----------------

Each queue is a vx_job_queue of four entries (vx_pkg::QUEUE_DEPTH) around a
vx_sync_fifo. full and level come from the level register, so they give the
level before that cycle's pop. A push is written at the clock edge that ends
its cycle and counts in level from that edge. The input unit and the
encoder pop the head with desc_pop in the cycle in which they take a
descriptor, and a push and a pop in one cycle both take effect.

The queues store descriptors as the register block pushes them and check no
field. Every descriptor in a queue has passed the refusal checks, so its
shortenings are within range and its stride and offset are below n_c'. The
input unit and the encoder rely on this when they step through the rows.

Register block
--------------

vx_apb_regs holds the staging registers, the error, interrupt and
statistics registers and the last status record. Its timing at the unit
ports is given below.

.. list-table::
   :header-rows: 1

   * - port
     - timing
   * - dec_push, enc_push
     - asserted from a register for one cycle, the cycle after the access
       phase of an accepted push
   * - dec_push_desc, enc_push_desc
     - driven by the staging registers, unchanged since the access phase of
       the push, apart from stride and offset, which come from registers
       that hold the staged values reduced modulo n_c'
   * - prdata, pslverr
     - formed in the access phase from the word select registered in the
       setup phase or the previous wait state
   * - dec_level, enc_level, enable_count
     - read in the access phase through one gate to prdata
   * - sent_status
     - must be stable in the cycle before status_sent
   * - return_done
     - pulsed in the cycle in which the last beat of a return frame
       transfers, registered before it counts

A push is decided in the access phase of the write, from that cycle's full
flag and the staging registers. APB access phases are at least two cycles
apart. For this reason the staging registers cannot change before the queue
takes the push, and a second push is not decided before the queue counts
the first.

The address is decoded in the setup phase into a one-hot word select, which
APB allows because paddr and pwrite hold from the setup phase through the
access phase. prdata is an AND-OR of the selected word over the current
register values, and every read returns the state of its access cycle. The
select registers have no reset, because a transfer that is set up while the
block is still in reset must read its word once ready rises. The queue
levels and the enable counter arrive late from other units. They join the
read data of the block's own registers in the last gate, and that read data
is kept as one net (the keep attribute on local_data) to stop synthesis from
merging them into the select tree.

The statistics adders take half_iters and corrected_bits from a copy of
sent_status that is registered in every cycle. The same copy holds one bit
for hinted_count, set when the count is not zero, and that bit enables
STAT_HINTED together with status_sent. Every update that status_sent makes
(LAST_STATUS, the counters and the interrupt bits) is still made at the edge
that ends the cycle of status_sent.

The last status record is kept as a status_t and read through
vx_pkg::status_beats, as the output unit sends it. The hint framing and hint
mismatch bits therefore appear in bits 24 and 25 of LAST_STATUS0, and the
hinted count in bits 16:0 of LAST_STATUS5, with no decoding in the block.

return_done arrives through logic from the return handshake, so it is
registered before it enables STAT_RETURNED, as enc_block_sent is for
STAT_ENC_BLOCKS. STAT_RETURNED therefore takes a frame at the edge after the
one at which its last beat transfers. It saturates like the other counters
and is read through the same word select, although its address 0x080 lies
after the enable counter rather than with them. STAT_HINTED follows it at
0x084.

The shortening fields of DEC_DESC0 and ENC_DESC0 (bits 24:20 for the rows,
29:25 for the columns) go to row_short and col_short of the descriptor
unchanged. The hint enable (DEC_DESC0 bit 30) and the track count minus one
(DEC_DESC2 bits 28:24) go to hint_en and tracks_minus_one in the same way.
Every value of these two fields is valid, so they take no part in the
refusal checks. A push is refused as invalid when either shortening is
above n/16 of its code or when the stride is not coprime with
n_c' = n_c - 8 col_short. Since n_c' is a multiple of 8 in every mode, the
stride must be odd and must share no odd prime factor with n_c'/8, which
lies between 4 and 32. The refusal checks and the interleave reduction are
placed in a module of their own, vx_apb_desc_checks, which the register
block instantiates once for both queues. Two constant tables, built at
elaboration by its functions, decide this in the access cycle without a
divider:

.. list-table::
   :header-rows: 1

   * - table
     - index
     - entry
   * - STRIDE_FACTORS
     - stride, 8 bits
     - one bit for each odd prime from 3 to 31 that divides the stride
   * - COLUMN_FACTORS
     - column code and column shortening, 7 bits
     - one bit for each odd prime that divides n_c'/8, empty for a code or
       shortening that is refused anyway

The stride is refused when the two entries share a bit. The check uses the
staged stride, which is coprime with n_c' exactly when its remainder is.

The stride and offset of both descriptor ports come from registers that load
the staged values reduced modulo n_c' in every cycle. n_c'/8 is
vx_pkg::line_words of the column code and shortening. The reduction
subtracts 4n_c', 2n_c' and n_c' in turn wherever they fit, which is enough
because n_c' is at least 32 for an accepted descriptor and every 8-bit value
is therefore below 8n_c'. The staging registers last change at the end of
an access phase at least two cycles before the access phase of the push, so
the registers already hold the reduced values of the push in its access
cycle and keep them while the queue takes it. The staging registers read
back as written. For example, stride 131 and offset 250 with n_c' = 120 are
queued as 11 and 10.

Row-only descriptors
~~~~~~~~~~~~~~~~~~~~

DEC_DESC0 bit 31 goes to row_only of the descriptor. DEC_ROW_MAP0 to
DEC_ROW_MAP7 (0x0C0 to 0x0DC) are read-write staging registers whose 256
bits go to row_map unchanged, bit k of DEC_ROW_MAPw being row 32w + k. They
are cleared by reset, keep their values after a push and are pushed with
every decoder descriptor, although only a row-only block uses the map. A
row-only push is refused as invalid, and the queue is left unchanged, in
the following cases. Each term enters dec_invalid of vx_apb_desc_checks
beside the other checks, which apply to a row-only descriptor as to any
other.

.. list-table::
   :header-rows: 1

   * - refusal
     - fields
     - formed
   * - return enabled
     - DEC_DESC0 bit 19
     - in the access cycle of the push
   * - more than one half-iteration
     - DEC_DESC0 bits 7:4
     - in the access cycle of the push
   * - empty map, or a listed row at or above n_c'
     - DEC_ROW_MAP0 to DEC_ROW_MAP7, column code and column shortening
     - registered in every cycle, from the staging registers

The stride check does not apply to a row-only descriptor, because the block
has no interleave. Its stride and offset are still reduced modulo n_c' and
queued as for any other block, and no unit reads them. A descriptor without
the row-only bit is checked exactly as before, whatever its map.

The map check would put 256 bits and the column shape in front of the
access-cycle decision, so it is formed a cycle ahead and registered in
dec_map_refused_q. n_c' is a multiple of 8, so the map is reduced to one bit
per byte, and a byte at or above byte n_c'/8 (vx_pkg::line_words of the
column code and shortening) that holds a row refuses the push, as does a map
without any row. The register loads this result from the staging registers
in every cycle, in the same way as the reduced stride and offset. A staging
register changes only at the edge that ends an access phase, and APB access
phases are at least two cycles apart, so the edge before the access cycle of
a push already loads the result of the final staging, and the staging holds
through that access cycle. Its reset value is that of the cleared map.
Assertions check that the register equals the check formed from the staging
whenever the staging held over the previous cycle, and that the map and the
column shape of a push are stable in the cycle before its access phase.

A row-only block never reports success, so STAT_DEC_FAILED and
IRQ_STATUS.DEC_FAIL take it when its rows_valid flag is clear, and every
other block when success is clear, as before. The choice is made in the copy
of sent_status that is registered in every cycle for the statistics adders,
so the failure bit enables the counter and sets the interrupt bit from a
flop, beside status_sent. The row-only and rows-valid flags of the last
status record appear in bits 26 and 27 of LAST_STATUS0 through
vx_pkg::status_beats, with no decoding in the block.

Three-dimensional descriptors
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The depth code field is 0 for a 2D block, and the register block passes
depth_en and the depth code (the field minus one) to the queues. The
reduction of the interleave modulo n_c' subtracts 4 n_c', 2 n_c' and n_c'
where they fit, and the three decisions form the quotient, which a 3D
descriptor carries as stride_planes and offset_planes and a 2D descriptor
leaves at zero. The column length of the reduction is registered a cycle
ahead of the subtractions, so the reduced values follow the staging
registers by two cycles. A staging write completes at least two cycles
before the queue takes a push, because the push needs its own setup and
access phases, so a push always carries the values of its own staging.

The size limit of a 3D block is registered from the staging registers in
every cycle, like the row-map check. Every dimension of a block that fits is
4 to 8 words, so the check refuses a dimension above 8 words and otherwise
compares the product of three 4-bit word counts with 128. The stride check
of a 3D descriptor adds the odd-prime factors of n_d'/8 to those of n_c'/8,
from the same constant tables.

Unit interfaces
---------------

Control signals are active high and single-cycle unless named as a level.
Every interface below is checked by the assertions at the end of the
module that drives or takes it.

.. code-block:: systemverilog

   module vx_input_formatter #(parameter vx_pkg::vx_cfg_t CFG = vx_pkg::VX_CFG) (
     input  logic clk,
     input  logic rst_n,
     input  logic s_llr_tvalid,
     output logic s_llr_tready,
     input  logic [127:0] s_llr_tdata,
     input  logic s_llr_tuser,
     input  logic s_llr_tlast,
     input  logic s_hint_tvalid,
     output logic s_hint_tready,
     input  logic [63:0] s_hint_tdata,
     input  logic s_hint_tuser,
     input  logic s_hint_tlast,
     input  logic desc_valid,
     input  vx_pkg::dec_desc_t desc,
     output logic desc_pop,
     input  logic load_ready,
     input  logic [1:0] load_buffer,
     output logic load_start,
     output logic load_done,
     output vx_pkg::load_info_t load_info,
     output vx_pkg::line_req_t array_load_req,
     output logic [vx_pkg::NUM_BANKS-1:0][vx_pkg::LLR_W-1:0] array_load_llr,
     output logic [vx_pkg::NUM_BANKS-1:0] array_load_hard);

   module vx_soft_array #(parameter vx_pkg::vx_cfg_t CFG = vx_pkg::VX_CFG) (
     input  logic clk,
     input  logic rst_n,
     input  vx_pkg::line_req_t load_req,
     input  logic [vx_pkg::NUM_BANKS-1:0][vx_pkg::LLR_W-1:0] load_llr,
     input  logic [vx_pkg::NUM_BANKS-1:0] load_hard,
     input  vx_pkg::decode_shape_t decode_shape,
     input  vx_pkg::region_req_t read_req,
     output vx_pkg::engine_in_t [vx_pkg::NUM_ENGINES-1:0] read_data,
     input  vx_pkg::region_req_t write_req,
     input  vx_pkg::engine_out_t [vx_pkg::NUM_ENGINES-1:0] write_data,
     input  vx_pkg::region_req_t pass_req,
     input  vx_pkg::line_req_t unload_req,
     output logic [vx_pkg::NUM_BANKS-1:0] unload_data,
     input  vx_pkg::line_req_t return_req,
     output logic [vx_pkg::NUM_BANKS-1:0][vx_pkg::LLR_W-1:0] return_data);

   module vx_iteration_scheduler #(parameter vx_pkg::vx_cfg_t CFG = vx_pkg::VX_CFG) (
     input  logic clk,
     input  logic rst_n,
     output logic load_ready,
     output logic [1:0] load_buffer,
     input  logic load_start,
     input  logic load_done,
     input  vx_pkg::load_info_t load_info,
     output logic unload_ready,
     output logic [1:0] unload_buffer,
     output vx_pkg::dec_desc_t unload_desc,
     output vx_pkg::status_t unload_status,
     input  logic unload_done,
     output vx_pkg::decode_shape_t decode_shape,
     output vx_pkg::region_req_t read_req,
     output vx_pkg::region_req_t write_req,
     output logic [15:0] line_start,
     output vx_pkg::half_cfg_t line_cfg,
     output logic [15:0] engine_in_valid,
     input  logic engine_out_valid,
     input  logic [15:0] report_valid,
     output logic block_start,
     output vx_pkg::load_info_t block_info,
     output logic half_start,
     output logic [3:0] half_index,
     output logic half_end,
     input  logic decision_valid,
     input  logic decision_stop,
     input  logic decision_reduced,
     input  logic block_done,
     input  vx_pkg::status_t block_status,
     output vx_pkg::region_req_t pass_req,
     output logic return_ready,
     input  logic return_done);

   module vx_convergence_ctrl #(parameter vx_pkg::vx_cfg_t CFG = vx_pkg::VX_CFG) (
     input  logic clk,
     input  logic rst_n,
     input  logic block_start,
     input  vx_pkg::load_info_t block_info,
     input  logic half_start,
     input  logic [3:0] half_index,
     input  logic half_end,
     output logic decision_valid,
     output logic decision_stop,
     output logic decision_reduced,
     output logic block_done,
     output vx_pkg::status_t block_status,
     input  logic [15:0] report_valid,
     input  vx_pkg::line_report_t [15:0] report,
     input  logic write_valid,
     input  vx_pkg::region_t write_region,
     input  vx_pkg::engine_out_t [15:0] write_data,
     input  logic [15:0][3:0] stage_enable,
     output logic [63:0] enable_count);

   module vx_output_unit #(parameter vx_pkg::vx_cfg_t CFG = vx_pkg::VX_CFG) (
     input  logic clk,
     input  logic rst_n,
     input  logic unload_ready,
     input  logic [1:0] unload_buffer,
     input  vx_pkg::dec_desc_t unload_desc,
     input  vx_pkg::status_t unload_status,
     output logic unload_done,
     output vx_pkg::line_req_t array_unload_req,
     input  logic [vx_pkg::NUM_BANKS-1:0] array_unload_data,
     output logic m_dec_tvalid,
     input  logic m_dec_tready,
     output logic [63:0] m_dec_tdata,
     output logic [1:0] m_dec_tuser,
     output logic m_dec_tlast,
     output logic status_sent,
     output vx_pkg::status_t sent_status);

   module vx_return_unit #(parameter vx_pkg::vx_cfg_t CFG = vx_pkg::VX_CFG) (
     input  logic clk,
     input  logic rst_n,
     input  logic return_ready,
     input  logic [1:0] unload_buffer,
     input  vx_pkg::dec_desc_t unload_desc,
     output logic return_done,
     output vx_pkg::line_req_t array_return_req,
     input  logic [vx_pkg::NUM_BANKS-1:0][vx_pkg::LLR_W-1:0] array_return_data,
     output logic m_ret_tvalid,
     input  logic m_ret_tready,
     output logic [127:0] m_ret_tdata,
     output logic m_ret_tuser,
     output logic m_ret_tlast);

   module vx_job_queue #(
     parameter type T = vx_pkg::dec_desc_t,
     parameter int unsigned DEPTH = vx_pkg::QUEUE_DEPTH
   ) (
     input  logic clk,
     input  logic rst_n,
     input  logic push,
     input  T push_data,
     output logic full,
     output logic [2:0] level,
     output logic valid,
     output T head,
     input  logic pop);

   module vx_apb_regs #(parameter vx_pkg::vx_cfg_t CFG = vx_pkg::VX_CFG) (
     input  logic clk,
     input  logic rst_n,
     input  logic ready,
     input  logic psel,
     input  logic penable,
     input  logic pwrite,
     input  logic [11:0] paddr,
     input  logic [31:0] pwdata,
     output logic [31:0] prdata,
     output logic pready,
     output logic pslverr,
     output logic irq,
     output logic dec_push,
     output vx_pkg::dec_desc_t dec_push_desc,
     input  logic dec_full,
     input  logic [2:0] dec_level,
     output logic enc_push,
     output vx_pkg::enc_desc_t enc_push_desc,
     input  logic enc_full,
     input  logic [2:0] enc_level,
     input  logic status_sent,
     input  vx_pkg::status_t sent_status,
     input  logic return_done,
     input  logic enc_block_sent,
     input  logic enc_framing_error,
     input  vx_pkg::tag_t enc_framing_tag,
     input  logic [63:0] enable_count);

   module vx_product_encoder #(parameter vx_pkg::vx_cfg_t CFG = vx_pkg::VX_CFG) (
     input  logic clk,
     input  logic rst_n,
     input  logic s_enc_tvalid,
     output logic s_enc_tready,
     input  logic [63:0] s_enc_tdata,
     input  logic s_enc_tuser,
     input  logic s_enc_tlast,
     output logic m_enc_tvalid,
     input  logic m_enc_tready,
     output logic [63:0] m_enc_tdata,
     output logic m_enc_tuser,
     output logic m_enc_tlast,
     input  logic desc_valid,
     input  vx_pkg::enc_desc_t desc,
     output logic desc_pop,
     output logic block_sent,
     output logic framing_error,
     output vx_pkg::tag_t framing_tag);

Array requests
~~~~~~~~~~~~~~

Every access of the soft array is carried as one request struct of vx_pkg,
from the unit that issues it through vx_tpc to the port registers of the
array. A beat of one row on the load, unload or return port is a
line_req_t, and a region of the buffer in the DECODE role on the read,
write or pass port is a region_req_t. The decode_shape port gives the shape
of that buffer as a decode_shape_t. The data of each port has a port of its
own beside the request.

.. list-table::
   :header-rows: 1

   * - line_req_t field
     - meaning
   * - valid
     - one beat is requested
   * - buffer
     - buffer in the LOAD role on the load port, in the UNLOAD role on the
       unload and return ports
   * - row_code, row_short
     - row code and row shortening of the block
   * - row
     - row of the beat, below n_c'
   * - beat
     - beat b of the row, which holds words 2b and 2b+1

.. list-table::
   :header-rows: 1

   * - region_req_t field
     - meaning
   * - valid
     - one region is requested
   * - region
     - the region (vx_pkg::region_t), with column = 0 on the pass port
   * - ext_copies
     - bit c set: extrinsic copy c is read (read and pass ports) or written
       (write port)
   * - lines
     - bit e set: engine e has a line in a row region whose rows take part.
       Column regions and the pass port set every bit

.. list-table::
   :header-rows: 1

   * - decode_shape_t field
     - meaning
   * - row_only
     - the block being decoded is a row-only block
   * - buffer
     - buffer in the DECODE role
   * - row_code, row_short
     - row code and row shortening of the block being decoded
   * - col_code, col_short
     - column code and column shortening of the block being decoded

The read and write ports set at most one bit of ext_copies, and never the
same bit in one cycle. The read port sets none in half-iteration 0, and the
write port none in the last half-iteration that the descriptor allows
unless return_en is set. The scheduler forms both masks from its registered
enable and copy select through one gate. The pass port carries the copies
of the return pass, in which bit 1 is set only together with bit 0.

The port registers of the array (vx_array_port_regs) take the request
types as type parameters and hold every request whole. From them the array
decodes one vx_pkg::bank_req_t for each access of the stores, with the
valid flag, the buffer, the extrinsic copies and the enable and address of
every bank, and vx_array_stores routes it to the banks of that buffer or
copy.

The output unit and the return unit issue their beats through
vx_read_pipeline, which takes the request, token and data types as type
parameters. It registers the row and beat of a read at its issue, carries a
valid flag and a token beside the read for the array's latency, and takes
the read data with the token into a capture register at the end of the
cycle in which the data leave the array. The other fields of the request come from registers of the unit that
hold through the block. The output unit clears valid for its flush and
status tokens, which pass the pipeline without a read. At most LATENCY + 2
reads are in flight, counted from the cycle after the issue through the
cycle of the capture, and the inflight output gives that count. Every
capture comes LATENCY + 2 cycles after its issue, in issue order with its
own token, which the pipeline's assertions check against a shadow queue.
The output unit and the return unit assert that their FIFO level plus
inflight never exceeds the FIFO depth.

The engine interface is given with the engine below. The top level vx_tpc
holds the reset synchronizer, which releases every unit together, and
drives the register block's ready input, which keeps pready low until the
block is ready. The stream units keep their tready and tvalid outputs low
while rst_n is low.

Engine
------

.. code-block:: systemverilog

   module vx_engine #(parameter vx_pkg::vx_cfg_t CFG = vx_pkg::VX_CFG) (
     input  logic clk,
     input  logic rst_n,
     input  logic line_start,
     input  vx_pkg::half_cfg_t line_cfg,
     input  logic in_valid,
     input  vx_pkg::engine_in_t in_beat,
     output logic out_valid,
     output vx_pkg::engine_out_t out_beat,
     output logic report_valid,
     output vx_pkg::line_report_t report,
     output logic [3:0] stage_enable);

A line of n' = line_n(code, shortening) positions enters as n'/8
consecutive beats starting with line_start, and line_cfg is sampled with
line_start. An unshortened line has n' = n. Lane k of beat b, on the input
and on the output, is position 8b + k of the line. With line_cfg.first_half set
the extrinsic inputs are ignored and taken as zero. Line starts come at
least S cycles apart. A line whose S differs from the previous line's may
start in the cycle of that line's report at the earliest.

Every input port feeds an intake register on the free-running clock, and
the engine works from these copies, one cycle behind the ports. Every
output is driven straight from a flop. The table gives the timing at the
ports, counted from the cycle in which line_start is high, for a line of
n' positions and S = slot_cycles(code, shortening, p).

.. list-table::
   :header-rows: 1

   * - event
     - cycles after line_start
   * - first output beat
     - engine_latency(S) = 3(S + 16) + 5
   * - other output beats
     - engine_latency(S) + 1 to engine_latency(S) + n'/8 - 1
   * - report_valid
     - engine_latency(S) + n'/8
   * - stage X window (X = 0 for A to 3 for D)
     - X(S + 16) + 1 to X(S + 16) + W_X

W_X is the window length given in the engine enable count of the decoding
chapter, whose line start is the registered one inside the engine. The
window lengths and the enable counts are therefore the same as they would
be without the intake register. stage_enable shows the union of the windows
over the lines that use the stage, with bit 0 for stage A and bit 3 for
stage D, and each bit is the enable of that stage's clock gate. Stage B and
C windows are left out for a skipped line. The last cycle of a stage D
window is the cycle of the line's report.

Besides its intake flop, line_start reaches the stage A bit of the
stage_enable register through one OR gate. The stage A clock must run in
the first cycle of the window, when the intake register already holds the
line start, so the enable is formed a cycle ahead from the port.

Each line in flight carries a small tag under which its settings, its line
buffers and the results of each stage are kept, and each stage starts from
a timestamp taken at the line start. Stage B keeps every candidate's metric,
flips, corrections and extension flag for stage C, and updates the
per-position minimum table over two cycles with forwarding, so that two
patterns in a row that correct the same position see each other's update.
Stage C scans the stored candidates for the least reliable positions, the
extension position and the decision's corrections, and copies the table
into a ring that stage D reads. The engine holds about 33 kbit of RAM (line
buffers, two reliability copies and the competitor ring) and about 15,000
flops, which is about three times the storage that the architecture
estimated for an engine.

Each stage runs on its own gated clock, and every gated flop of the engine
is on one of these four clocks, so the enable count covers all of them. The
pattern decoder is split between stages A and B. Its input register and the
running base syndrome take the intake beats on the stage A clock, while the
pattern syndromes, the solver pipeline, the extension check and the results
run on the stage B clock. The base syndrome of a line reaches stage B
through the intake tables. A window lasts until the clock edge that clears
the last valid flag of the line in that stage, so the RAM ports on the
free-running clock see no stray read or write while a stage clock is
stopped. Where W_X exceeds S, the windows of lines in consecutive slots
overlap, and a new window only ever extends the one in progress. Every
result handed to a later stage is kept in flops or RAM words, which hold
their value while the clock is stopped.

.. list-table::
   :header-rows: 1

   * - stage
     - last enabled cycle of a window
     - held across a stopped clock
   * - A
     - the fifth cycle after the last beat, in which the sorter result is
       written to the intake tables
     - least reliable positions and reliabilities, base syndrome and
       extension reliability of each line tag, soft and reliability line
       buffers
   * - B
     - the third cycle after the last solver result, in which the last
       minimum table write is made
     - decision of each line, minimum table groups, candidate ring, lines
       waiting for their results
   * - C
     - the cycle after the last candidate read, with the last scan update,
       or the cycle of the last table word copied, whichever is later
     - scan result of each line, competitor ring
   * - D
     - the cycle of the report, which clears report_valid
     - report, line settings of the two lines in output

Shortened lines
~~~~~~~~~~~~~~~

The engine works out n'/8 from line_cfg.code and line_cfg.shortening when a
line starts and keeps it with the line's settings. The intake, the sorter,
the table copy of stage C and the output run over n'/8 beats, and the
extension position is n'-1. The running base syndrome takes no account of
the shortening, because Horner's rule over n' positions already weights
position j with X(j) = alpha^(n'-2-j).

The contribution tables of the pattern decoder are indexed by the parent
code's position. Stage B therefore hands each least reliable position to the
pattern decoder moved up by s = 8 x line_cfg.shortening, so position j of a
shortened line reads the parent's entry j + s, and the extension position
n'-1 reads the parent's position n-1, which contributes nothing. The solver
looks each locator up as a parent position q. A locator in use with q < s
names a dropped position, and the pattern then fails with no correction, for
the locator of t=1 and for either locator of t=2. Every other correction is
position q - s of the shortened line. With a shortening of 0 no locator can
be dropped.

A line takes ceil(n'/64) groups of the minimum table and n' positions of
each line buffer ring. S is never below n'/8 or 8, so the rings, the
minimum table and the line tags hold every line in flight at any permitted
shortening.

The following is visible at the ports for a shortened line. Everything else
in this section holds as for an unshortened line.

.. list-table::
   :header-rows: 1

   * - item
     - shortened line
   * - line_cfg.shortening
     - at most short_max(code), checked by assertion
   * - input beats, output beats
     - n'/8 each, lane k of beat b being position 8b + k
   * - slot
     - S = max(n'/8, 2^p)
   * - first output beat, report_valid
     - engine_latency(S) and engine_latency(S) + n'/8
   * - stage windows
     - W_A = n'/8 + 5, W_B = 2^p + 11, W_C = max(2^p + 2, n'/8 + 1),
       W_D = n'/8 + 5
   * - report.diff_count
     - counted over the n' positions of the line
