Interface
=========

Vauxite-TPC has one clock, one reset, an APB slave for descriptors, status
and statistics, an interrupt output and six AXI4-Stream ports. The decoder
takes channel LLRs on the LLR input and returns user data and a status record
on the decoded output. A block is a two-dimensional product of a row code
and a column code, or a three-dimensional one when its descriptor also
selects a depth code. The servo channel can mark stretches of tape as
erased on the hint input. Rows of a block that were written again on the
tape can be sent alone as a row-only block, which is decoded by its row
code. For a block that fails with the return enabled,
the decoder also sends the extrinsic information of the block on the return
output, for the read channel's detector. The encoder takes user data on the
encoder input and returns the coded block on the encoder output. Every block needs a
descriptor, pushed over APB into the decoder or encoder queue before the
block starts.

Ports
-----

.. list-table::
   :header-rows: 1

   * - port
     - dir
     - width
     - function
   * - clk
     - in
     - 1
     - clock of every unit, 425 MHz
   * - rst_n
     - in
     - 1
     - asynchronous reset, active low
   * - psel, penable, pwrite
     - in
     - 1
     - APB control
   * - paddr
     - in
     - 12
     - APB byte address, bits 1:0 ignored
   * - pwdata
     - in
     - 32
     - APB write data
   * - prdata
     - out
     - 32
     - APB read data
   * - pready
     - out
     - 1
     - APB ready
   * - pslverr
     - out
     - 1
     - APB error, asserted for an unmapped address
   * - irq
     - out
     - 1
     - interrupt, high while an enabled interrupt status bit is set
   * - s_llr_tvalid, s_llr_tready
     - in, out
     - 1
     - LLR input handshake
   * - s_llr_tdata
     - in
     - 128
     - sixteen 8-bit soft values
   * - s_llr_tuser
     - in
     - 1
     - first beat of a block
   * - s_llr_tlast
     - in
     - 1
     - last beat of a block
   * - s_hint_tvalid, s_hint_tready
     - in, out
     - 1
     - hint input handshake
   * - s_hint_tdata
     - in
     - 64
     - hint list header or record
   * - s_hint_tuser
     - in
     - 1
     - header beat of a hint list
   * - s_hint_tlast
     - in
     - 1
     - last beat of a hint list
   * - m_dec_tvalid, m_dec_tready
     - out, in
     - 1
     - decoded output handshake
   * - m_dec_tdata
     - out
     - 64
     - user data, then status
   * - m_dec_tuser
     - out
     - 2
     - bit 0 first beat of a block, bit 1 status beat
   * - m_dec_tlast
     - out
     - 1
     - last status beat of a block
   * - m_ret_tvalid, m_ret_tready
     - out, in
     - 1
     - return output handshake
   * - m_ret_tdata
     - out
     - 128
     - sixteen 8-bit return values
   * - m_ret_tuser
     - out
     - 1
     - first beat of a frame
   * - m_ret_tlast
     - out
     - 1
     - last beat of a frame
   * - s_enc_tvalid, s_enc_tready
     - in, out
     - 1
     - encoder input handshake
   * - s_enc_tdata
     - in
     - 64
     - user data
   * - s_enc_tuser
     - in
     - 1
     - first beat of a block
   * - s_enc_tlast
     - in
     - 1
     - last beat of a block
   * - m_enc_tvalid, m_enc_tready
     - out, in
     - 1
     - encoder output handshake
   * - m_enc_tdata
     - out
     - 64
     - coded bits
   * - m_enc_tuser
     - out
     - 1
     - first beat of a block
   * - m_enc_tlast
     - out
     - 1
     - last beat of a block

Every stream follows AXI4-Stream: a beat transfers in a cycle in which
tvalid and tready are both high, and an asserted tvalid and its data stay
until the beat transfers.

Every port but clk is synchronous to the rising edge of clk. The logic
outside the block is given the following share of the 2,350 ps cycle.

.. list-table::
   :header-rows: 1

   * - ports
     - maximum delay
     - minimum delay
   * - inputs, including rst_n
     - valid at most 700 ps after the edge
     - held at least 50 ps after the edge
   * - outputs
     - needed 700 ps before the next edge
     - may change 50 ps after the edge

Block geometry
--------------

A block is an array of n_c' rows by n_r' columns, where n_r' is the length
of the row code and n_c' the length of the column code after the
descriptor's shortening (see the decoding rules, sections Component codes
and Shortened codes). Without shortening n_r' = n_r and n_c' = n_c. Rows 0
to k_c'-1 and columns 0 to k_r'-1 hold the user data, which is k_r' k_c'
bits. A block crosses the channel as n_c' lines of n_r' positions, and line
i of the block is row (offset + stride i) mod n_c', with the stride and
offset of the block's descriptor. A row-only block crosses it as the lines
of its listed rows only (see Row-only blocks).

.. list-table::
   :header-rows: 1

   * - mode (rows x columns)
     - user bits
     - LLR input beats
     - user data beats
     - encoder output beats
   * - (64,57) x (64,57)
     - 3,249
     - 256
     - 51
     - 64
   * - (128,120) x (128,120)
     - 14,400
     - 1,024
     - 225
     - 256
   * - (256,239) x (256,239)
     - 57,121
     - 4,096
     - 893
     - 1,024
   * - (64,57) x (64,57), both shortened by 1
     - 2,401
     - 224
     - 38
     - 56
   * - (128,120) x (128,120), both shortened by 3
     - 9,216
     - 728
     - 144
     - 208
   * - (256,239) x (256,239), both shortened by 1
     - 53,361
     - 3,968
     - 834
     - 992
   * - (256,239) rows shortened by 16 x (64,57) columns shortened by 4
     - 2,775
     - 256
     - 44
     - 64

The shortenings are given in units of eight positions. Other modes follow
from the same rules: the LLR input has n_c' ceil(n_r'/16) beats, the user
data ceil(k_r' k_c' / 64) beats and the encoder output n_c' ceil(n_r'/64)
beats.

Three-dimensional blocks
~~~~~~~~~~~~~~~~~~~~~~~~

A descriptor with a depth code describes a block of n_d' planes, each an
array of n_c' rows by n_r' columns, where n_d' is the length of the depth
code after the depth shortening. Position (z, r, c) lies in row (z, r), in
column (z, c) and in depth line (r, c) (see the decoding rules, section
Third dimension). Planes 0 to k_d'-1, rows 0 to k_c'-1 and columns 0 to
k_r'-1 hold the user data, which is k_d' k_c' k_r' bits.

Row r of plane z is flat row R = z n_c' + r. The block crosses the channel
as n_d' n_c' lines of n_r' positions, one for each flat row, and line i is
flat row (offset + stride i) mod n_d' n_c' (see the decoding rules, section
Interleave).

A 3D block holds at most 65,536 positions, the size of one block buffer,
and a push whose n_r' n_c' n_d' is larger is refused. Every dimension of an
accepted 3D block therefore lies between 32 and 64. Its codes are (64,57),
shortened by 0 to 4 units, and (128,120) shortened by 8 units to a length
of 64, and the (256,239) code never takes part. Shapes are written
n_r' x n_c' x n_d' below.

.. list-table::
   :header-rows: 1

   * - shape
     - codes (rows, columns, depth)
     - user bits
     - LLR input beats
     - user data beats
     - encoder output beats
   * - 40 x 40 x 40
     - (64,57), each shortened by 3
     - 35,937
     - 4,800
     - 562
     - 1,600
   * - 48 x 40 x 32
     - (64,57), shortened by 2, 3 and 4
     - 33,825
     - 3,840
     - 529
     - 1,280
   * - 32 x 32 x 64
     - (64,57) shortened by 4, (64,57) shortened by 4, (128,120) shortened
       by 8
     - 35,000
     - 4,096
     - 547
     - 2,048
   * - 64 x 32 x 32
     - (128,120) shortened by 8, (64,57) shortened by 4, (64,57) shortened
       by 4
     - 35,000
     - 4,096
     - 547
     - 1,024

In general the LLR input of a 3D block has n_d' n_c' ceil(n_r'/16) beats,
the user data ceil(k_d' k_c' k_r' / 64) beats and the encoder output
n_d' n_c' ceil(n_r'/64) beats. A descriptor without a depth code describes
a 2D block, to which nothing in this subsection applies.

Decoding rate
-------------

A half-iteration decodes its lines in g slots of S = max(n'/8, 2^p) cycles,
where n' is the length of these lines and g is the number of slots given in
the decoding rules, section Engine enable count (ceil(L/16) for the L lines
of a 2D block). An engine gives the first output beat of a line 3S + 53
cycles after the line starts, which is 77 cycles at S = 8 and 149 cycles at
S = 32. A half-iteration of a 2D block, together with the convergence check
that follows it, takes at most

    T = (g + 2) S + n'/8 + 69

cycles, which is 677 cycles for (256,239) lines at any p. The pipeline
fill does not shrink with n', and S never drops below 2^p, so a shortened
block decodes in fewer cycles than its parent code but at a lower rate of
user data. The rate target of 400 MB/s
applies to the unshortened (256,239)-squared mode. The following cycles per
block were measured by `make test` (top_short_rate) at eight
half-iterations with early termination off, with the streams not limiting.
MB/s are at 425 MHz.

.. list-table::
   :header-rows: 1

   * - mode (both dimensions)
     - shortening
     - user bits
     - cycles per block, p = 3
     - MB/s, p = 3
     - cycles per block, p = 5
     - MB/s, p = 5
   * - (56,49)
     - 1
     - 2,401
     - 1,000
     - 127.6
     - 2,152
     - 59.3
   * - (40,33)
     - 3
     - 1,089
     - 920
     - 62.9
     - 1,879
     - 30.8
   * - (120,112)
     - 1
     - 12,544
     - 1,879
     - 354.7
     - 3,239
     - 205.7
   * - (88,80)
     - 5
     - 6,400
     - 1,352
     - 251.5
     - 2,696
     - 126.1
   * - (248,231)
     - 1
     - 53,361
     - 5,272
     - 537.7
     - 5,416
     - 523.4
   * - (200,183)
     - 7
     - 33,489
     - 3,760
     - 473.2
     - 4,600
     - 386.8

The unshortened (256,239)-squared mode takes 5,424 cycles per block at p = 4
with 10% stalls on both streams (top_throughput). A row-only block runs at
most one row half-iteration, whose g slots are the groups of sixteen rows
that hold a listed row.

A 3D block decodes rows, columns and depth lines in turn, and each
half-iteration has the slot length and the number of slots of its own
lines (see the decoding rules, section Engine enable count). The
convergence check of a 3D block takes a pass over the crossing lines, so a
3D half-iteration takes at most T + n_d' n_c'/16 + 3 cycles. The
requirements set no rate for 3D blocks. The cycles per block of the shapes
under Three-dimensional blocks are measured by `make test` (top_3d_rate) in
the same way as for the shortened modes, at eight half-iterations with
early termination off and the streams not limiting.

.. list-table:: Cycles per block of 3D shapes
   :header-rows: 1

   * - shape
     - user bits
     - cycles per block, p = 3 (top_3d_rate)
     - cycles per block, p = 5 (top_3d_rate)
   * - 40 x 40 x 40
     - 35,937
     - 8,660
     - 31,124
   * - 48 x 40 x 32
     - 33,825
     - 7,738
     - 27,706
   * - 32 x 32 x 64
     - 35,000
     - 8,611
     - 30,499
   * - 64 x 32 x 32
     - 35,000
     - 7,783
     - 28,135

A failing block with the return enabled keeps the decoding buffer for its
return pass, which takes one cycle for every 128 positions of the block
(ceil(n_c'/16) n_r'/8 cycles for each plane, and a 2D block has one plane)
plus 7 cycles, before the next block starts decoding. A (256,239)-squared
block at eight half-iterations with the return enabled and failing takes
5,943 cycles per block with random backpressure on every stream
(top_return_throughput).

Once the blocks before it have been sent on the decoded output and the
return output, the first decoded beat of a block is valid at most

    t_hold + 23 + T_1 + ... + T_H

cycles after its last LLR beat, where H is the half-iteration limit, T_h is
the bound of half-iteration h (rows, columns and depth lines in turn) and
t_hold is the hold of `s_llr_tready` after the last beat (see LLR input).
A block cut short counts from its last completed beat (see Framing), and a
failing block with the return enabled adds its return pass. A
(256,239)-squared block at H = 8 gives its first decoded beat within 5,445
cycles of its last LLR beat.

LLR input
---------

Each beat carries sixteen lanes of eight bits. Lane k (bits 8k+7 to 8k) of
beat b of a line is position 16b+k of that line. Bit 7 of a lane is the
erasure flag and bits 6 to 0 are a signed soft value from -64 to 63, where a
positive value means bit 0. The soft value is saturated to -31..31. An
erased lane enters as 0 whatever its soft value, and is counted as an
erasure. A line has ceil(n_r'/16) beats, every line starts on a new beat,
and a block has n_c' lines (n_d' n_c' for a 3D block, and one for each
listed row for a row-only block). When n_r'/8 is odd, lanes 8 to 15 of the
last beat of every line lie past the line and are ignored with their erasure
flags. They are not stored, not counted as erasures and have no effect on
the block.

`s_llr_tuser` marks the first beat of a block and `s_llr_tlast` its last.
The input unit starts a block only at a beat with `s_llr_tuser` set, and
takes the next decoder descriptor from the queue at that beat. It holds
`s_llr_tready` low while the decoder queue is empty or no block buffer is
free, so a block can wait at its first beat for software to push its
descriptor. `s_llr_tready` is driven by a flop. Once the load checks of the
previous block have finished, it rises at the clock edge after the one at
which a descriptor enters the empty queue, when a block buffer is free, no
marked beat is held and the block takes no hint list. Within a block
`s_llr_tready` is high.

A marked beat that cuts a block (see Framing) transfers at once and is held
in the input unit. The block that it starts begins only once the cut block
has been completed and its hold has passed, and while a descriptor and a
free buffer are available. Its descriptor leaves the queue at the edge at
the end of the cycle in which the held beat is taken, which is the last
cycle of `s_llr_tready` low before the block's second beat can transfer,
and QUEUE_LEVEL counts the descriptor until that edge. A held beat that
also carries `s_llr_tlast` ends its block at once, and its descriptor
leaves the queue in the same way.

After the last beat of a block `s_llr_tready` stays low while the load
checks finish. A block with fewer than d_r stuck columns (see the decoding
rules, section Erasures and erasure overload) holds it low for 6 cycles. A
block with at least d_r stuck columns takes a pass over its n_c' rows to
find the dead rows and dead columns and holds it low for n_c' + 11 cycles,
which is 267 cycles for a (256,239)-squared block. A 3D block takes the pass
when at least d_r columns and at least d_r depth lines are stuck. Its pass
covers the n_d' n_c' flat rows and holds `s_llr_tready` low for
n_d' n_c' + 11 cycles, and without the pass the hold is 6 cycles. The input
stays stalled for longer while the decoder queue is empty or no block
buffer is free.

Framing
~~~~~~~

.. list-table::
   :header-rows: 1

   * - case
     - handling
   * - `tlast` before the expected last beat
     - the block ends with that beat and its missing positions are
       erasures; framing error
   * - `tuser` on any beat after the first, the expected last beat
       included
     - the block ends before that beat, its missing positions are
       erasures, and the marked beat starts the next block; framing error
   * - no `tlast` on the expected last beat
     - the block ends there, and later beats are dropped up to the next
       `tuser`; framing error
   * - beats without `tuser` between blocks
     - dropped, and no descriptor is taken for them
   * - beats after reset
     - dropped up to the first beat with `tuser`

The framing error is reported in the block's status record and counted in
STAT_DEC_FRAMING. A short block is completed at one beat of the line layout
per cycle (sixteen positions, or eight in the last beat of a line when
n_r'/8 is odd) with `s_llr_tready` low, and the hold after its last beat is
counted from the last completed beat.

Hint input
----------

The hint input carries erasure hints from the servo channel. A block whose
descriptor sets the hint enable takes exactly one hint list, and a block
without it takes none. A list is a header beat, marked by `s_hint_tuser`,
followed by the number of records that the header gives, one record per
beat, with `s_hint_tlast` on the last beat of the list.

.. list-table:: Hint header beat
   :header-rows: 1

   * - bits
     - field
   * - 15:0
     - tag of the block that the list belongs to
   * - 19:16
     - record count, 0 to 8

.. list-table:: Hint record beat
   :header-rows: 1

   * - bits
     - field
   * - 31:0
     - track mask, bit t for track t
   * - 47:32
     - first L of the interval
   * - 63:48
     - last L of the interval

Other bits of a header are ignored. The positions that a record erases
are given in the decoding rules (section Erasure hints).

The input unit takes a block's list after the block before it has loaded and
once the block's descriptor is at the head of the decoder queue, and holds
`s_llr_tready` low until the list has been taken. The first LLR beat of the
block can transfer at the latest in the fourth cycle after the one in which
the last beat of the list transfers, when a block buffer is free. For a list
that ends at its header, or a header that does not match, the same bound
counts from the later of the cycle in which the header transfers and the
first cycle in which the input unit waits for the block with its descriptor
at the head of the queue. From that beat on the block loads in exactly as
many cycles as the same block without hints and with the hinted positions
flagged as erasures instead, and the hold after its last beat is the one
given under LLR input for that block. A marked beat that cuts a block still
transfers at once and is held, as given under LLR input, and the block that
it starts waits in the input unit until its list has been taken.
`s_hint_tready` is high only while the input unit takes a list, and is low
in reset, for blocks without hints and while a block loads.

The header's tag is compared with the tag of the block's descriptor. When
the two are equal the records follow. When they differ, the block is
decoded without hints and its status sets the hint mismatch flag. The
header is then kept in the input unit and compared again with the next
block that enables hints, and the list's records stay on the port until
then. A reset that cuts a list, or that falls between a list and its
block, therefore leaves the hint input at most one list ahead of the LLR
input. When the host sends the block of the lost list again after the
reset, that block is reported with the mismatch flag, and lists and blocks
pair again from the next one on. A host whose servo sends no list for a
block with hints enabled stalls the LLR input, as a host that sends no LLRs
would.

.. list-table:: Hint framing
   :header-rows: 1

   * - case
     - handling
   * - record count above 8
     - the counted records are all taken, those after the eighth are
       discarded, and the hint framing error is set
   * - `tlast` before the last counted beat
     - the list still ends after its counted records, and the hint framing
       error is set
   * - no `tlast` on the last counted beat
     - the list ends there, and the hint framing error is set
   * - `tuser` before the last counted record
     - the list ends before that beat and the block uses the records taken
       so far. The marked beat is kept as the header of the next list and
       is compared only after the block has loaded. The hint framing error
       is set
   * - beats without `tuser` while the input unit waits for a header
     - taken and dropped, with no flag for any block
   * - beats after reset
     - dropped up to the first beat with `tuser` while the next block with
       hints waits for its list

The last counted beat of a list with a record count of 0 is its header.
The hint framing error is reported in the status record of the block that
took the list. A list whose header does not match takes no records and sets
no hint framing error.

Row-only blocks
---------------

Read-while-write verification writes the failing rows of a block again
further down the tape and reads them back without the rest of their block.
They are sent as a row-only block, whose descriptor sets the row-only bit
and lists the rows in the row map (DEC_ROW_MAP0 to DEC_ROW_MAP7, see
Decoder descriptor). The map numbers rows in the shortened block, as the
failing row map of the status does, so the failing row map of a 2D block
can be pushed as the row map of its rewrite (that of a 3D block cannot, see
the decoding rules, section Status of a 3D block). A failing block whose row
map is empty cannot be rewritten as a row-only block. A row-only block is
decoded by its row code alone, in at most one row half-iteration (see the
decoding rules, section Row-only re-decode). No state is kept from the
block whose rows were written again.

A row-only block with m listed rows has m lines on the LLR input. Line i is
the i-th listed row in increasing row order, and each line has
ceil(n_r'/16) beats in the layout of any other line, so the block has
m ceil(n_r'/16) beats. The interleave stride and offset are not used. The
framing rules apply to this length, and the positions that a short block
does not bring are erasures of its listed rows. Rows that the map does not
list are not part of the block. A row-only block counts no stuck columns,
so `s_llr_tready` stays low for 6 cycles after its last beat. A row-only
block can take a hint list, whose lines are counted over the m lines of the
block.

A row-only block never reports success, because its decisions are not a
product codeword. Its rows-valid bit gives its result instead, and
STAT_DEC_FAILED and IRQ_STATUS.DEC_FAIL take the block when that bit is
clear. The return enable cannot be combined with the row-only bit (see Push
and refusal).

Decoded output
--------------

A block leaves in the order in which its first LLR beat arrived. It starts
with ceil(k_r' k_c' / 64) data beats, which hold rows 0 to k_c'-1 and
columns 0 to k_r'-1 of the decisions in row-major order. User bit u (row u
div k_r', column u mod k_r') is bit u mod 64 of data beat u div 64, and the
bits past the last user bit are zero. Eleven status beats follow, and twelve
for a 3D block. `m_dec_tuser[0]` marks the first beat of every block,
`m_dec_tuser[1]` marks every status beat, and `m_dec_tlast` marks the last
status beat.

A 3D block has ceil(k_d' k_c' k_r' / 64) data beats, which hold planes 0 to
k_d'-1, rows 0 to k_c'-1 and columns 0 to k_r'-1 of the decisions, with the
plane most significant and the column least. User bit
u = (z k_c' + r) k_r' + c is position (z, r, c), packed in the same way.

The data beats of a row-only block hold columns 0 to k_r'-1 of the
decisions of its listed rows below k_c', in increasing row order and packed
in the same way. With m_d such rows the block has ceil(k_r' m_d / 64) data
beats, and user bit u is column u mod k_r' of the (u div k_r')-th of these
rows. A block whose listed rows all lie at or above k_c' (parity rows only)
has no data beat, so its first status beat carries `m_dec_tuser` = 3.

.. list-table:: Status beats
   :header-rows: 1

   * - beat
     - bits
     - field
   * - 0
     - 15:0
     - tag
   * - 0
     - 19:16
     - half-iterations run
   * - 0
     - 20
     - success
   * - 0
     - 21
     - erasure overload
   * - 0
     - 22
     - framing error
   * - 0
     - 23
     - return frame sent
   * - 0
     - 24
     - hint framing error
   * - 0
     - 25
     - hint mismatch
   * - 0
     - 26
     - row-only block
   * - 0
     - 27
     - rows valid
   * - 0
     - 28
     - third dimension, the block has a depth code
   * - 0
     - 48:32
     - corrected-bit count
   * - 1
     - 16:0
     - erasure count
   * - 1
     - 31:20
     - failing depth-line count
   * - 1
     - 43:32
     - failing row count
   * - 1
     - 59:48
     - failing column count
   * - 2
     - 31:0
     - engine enable count of the block
   * - 2
     - 48:32
     - hinted positions
   * - 3 to 6
     - 63:0
     - failing row map, row r in bit r mod 64 of beat 3 + r div 64
   * - 7 to 10
     - 63:0
     - failing column map, column c in bit c mod 64 of beat 7 + c div 64
   * - 11
     - 63:0
     - failing plane map, plane z in bit z (3D blocks only)

Bits not listed are zero, and a 2D block has a depth-line count of 0.
Rows, columns and planes are numbered in the shortened block, and map bits
at and above n_c' (rows), n_r' (columns) or n_d' (planes) are zero. Beat 11
is sent by 3D blocks only. The meaning of each field is given in the
decoding rules, sections Status and Status of a 3D block.

Return output
-------------

A block whose status record has the return frame bit set sends one frame on
the return output. The bit is set when the block's descriptor enables the
return and the block ends without success. Every other block sends no frame.

The frame has the layout of a block on the LLR input. It holds as many lines
of ceil(n_r'/16) beats as the block has on that input (n_c', or n_d' n_c'
for a 3D block), in the same channel order, and every line starts on a new
beat. Lane k (bits 8k+7 to 8k) of beat b of a line holds the return value of
position 16b+k of that row. Bits 6:0 of a lane are the value as a 7-bit
two's complement number from -31 to 31 and bit 7, the erasure bit, is zero.
When n_r'/8 is odd, lanes 8 to 15 of the last beat of a line are zero. The
value is defined in the decoding rules, section Return frame.
`m_ret_tuser` marks the first beat of a frame and `m_ret_tlast` the last.

Frames leave in block order. A block's frame and its decoded output are
sent independently, so the order of beats between the two streams is free.
The buffer that holds a block is freed only when both have been sent, and
both streams serve the buffers in block order, so a later block's decoded
output waits for the frame of an earlier block. A host that holds
`m_ret_tready` low therefore stops the decoded output after the block whose
frame is held and, once the three buffers are full, the LLR input with
`s_llr_tready` low. No block is lost. No interrupt is raised for a frame.

Encoder input
-------------

User data is packed as on the decoded output, in ceil(k_r' k_c' / 64) beats,
or ceil(k_d' k_c' k_r' / 64) for a 3D block, with `s_enc_tuser` on the first
and `s_enc_tlast` on the last. The encoder starts a block only at a beat
with `s_enc_tuser` set. Between blocks it holds `s_enc_tready` low while
the encoder queue is empty or no transposition buffer is free, also for
beats that will be dropped, and a marked beat takes the next encoder
descriptor at the edge at which it transfers. `s_enc_tready` is driven by a
flop and rises at the clock edge after the one at which a descriptor enters
the empty queue, when a transposition buffer is free and the input buffer
has room.

.. list-table:: Encoder framing
   :header-rows: 1

   * - case
     - handling
   * - `tlast` before the expected last beat
     - the block ends with that beat and its missing user bits are zero
   * - `tuser` on any beat after the first, the expected last beat
       included
     - the block ends before that beat, its missing user bits are zero, and
       the marked beat starts the next block
   * - no `tlast` on the expected last beat
     - the block ends there, and later beats are dropped up to the next
       `tuser`
   * - beats without `tuser` between blocks, or after reset
     - dropped, and no descriptor is taken for them

A marked beat that cuts a block transfers at once and is held in the
encoder. The block that it starts begins once the cut block has been
completed with zeros, and while a descriptor and a free transposition buffer
are available. Its descriptor leaves the queue at the edge at which the held
beat is taken, and QUEUE_LEVEL counts it until that edge. `s_enc_tready` is
low from the marked beat until after that edge, and then rises as it would
after a first beat that had transferred at that edge.

The encoder takes a beat every cycle only while its input buffer has room.
It makes at most one output beat every four cycles, which is well above the
rate of the decoder. Beats made while `m_enc_tready` is low wait in a FIFO
of four beats and can then transfer in consecutive cycles.

Each of the first three cases sets ERROR.ENC_FRAMING and stores the block's
tag in ENC_FRAMING_TAG at the clock edge after the one at which the beat
that decides the case transfers. The block is still encoded and sent.

Encoder output
--------------

The coded block leaves as n_c' lines in channel order, line i being row
(offset + stride i) mod n_c' of the codeword array. A 3D block leaves as
n_d' n_c' lines, line i being flat row (offset + stride i) mod n_d' n_c'.
The encoder sends a 3D block once its row pass over the k_d' k_c' data
rows, its column pass over every data plane and its depth pass over every
depth line are complete (see the decoding rules, section Third dimension,
for the codeword). A line has ceil(n_r'/64) beats and every line starts on
a new beat. Bit k of beat b of a line is position 64b+k, and the bits past
position n_r'-1 of the last beat of a line are zero. `m_enc_tuser` marks
the first beat of a block and `m_enc_tlast` the last. Blocks leave in the
order in which they started.

Reset
-----

`rst_n` is asserted asynchronously and released through a two-flop
synchronizer. While it is asserted, and until the second rising edge of
`clk` after its release, every `tready` and `tvalid` output is low and
`pready` is low, so no port accepts a transfer. A transfer that is started
in the first cycle after release completes normally once the block is
ready.

A reset discards every block in flight in either direction, empties both
descriptor queues, and clears the staging registers (the row map included),
statistics, error and interrupt bits and the last status record. It also
discards a partly taken hint list and any kept hint header. A block that was
partly sent on the decoded or encoder output, and a frame partly sent on the
return output, is abandoned without `tlast`. The receiver recognises the
next block or frame by its first-beat marker (`tuser[0]` or `m_ret_tuser`),
and a first beat always discards any unfinished block or frame at the
receiver. RAM contents are not reset and are never read before they are
written for the current block.

APB
---

The APB slave has no wait states once the block is ready. Reads of
write-only registers return 0. Writes to read-only registers are ignored.
Bits that a register's table does not list read as 0 and are ignored on
write, except in the staging registers, which read back as written. An
access to an address that is not in the map completes with `pslverr` and
reads as 0.

.. list-table:: Register map
   :header-rows: 1

   * - offset
     - name
     - access
     - function
   * - 0x000
     - ID
     - RO
     - 0x5658_0105: bits 31:16 block code 0x5658, bits 15:8 major
       version 1, bits 7:0 minor version 5
   * - 0x004
     - CONFIG
     - RO
     - bits 7:0 number of engines (16), bits 11:8 queue depth (4)
   * - 0x010
     - DEC_DESC0
     - RW
     - decoder staging, modes and enables
   * - 0x014
     - DEC_DESC1
     - RW
     - decoder staging, interleave and tag
   * - 0x018
     - DEC_DESC2
     - RW
     - decoder staging, thresholds
   * - 0x01C
     - DEC_DESC3
     - RW
     - decoder staging, alpha table
   * - 0x020
     - DEC_DESC4
     - RW
     - decoder staging, beta table
   * - 0x024
     - DEC_PUSH
     - WO
     - any write pushes the decoder staging registers
   * - 0x030
     - ENC_DESC0
     - RW
     - encoder staging, modes
   * - 0x034
     - ENC_DESC1
     - RW
     - encoder staging, interleave and tag
   * - 0x038
     - ENC_PUSH
     - WO
     - any write pushes the encoder staging registers
   * - 0x040
     - QUEUE_LEVEL
     - RO
     - bits 2:0 decoder queue level, bits 10:8 encoder queue level
   * - 0x044
     - ERROR
     - W1C
     - sticky error bits
   * - 0x048
     - ENC_FRAMING_TAG
     - RO
     - tag of the last encoder block with a framing error
   * - 0x050
     - IRQ_STATUS
     - W1C
     - interrupt status
   * - 0x054
     - IRQ_ENABLE
     - RW
     - interrupt enables
   * - 0x060
     - STAT_DEC_BLOCKS
     - RO
     - decoded blocks sent
   * - 0x064
     - STAT_DEC_FAILED
     - RO
     - decoded blocks sent without success, counting a row-only block when
       its rows-valid bit is clear
   * - 0x068
     - STAT_ENC_BLOCKS
     - RO
     - encoded blocks sent
   * - 0x06C
     - STAT_HALF_ITERS
     - RO
     - sum of half-iterations run
   * - 0x070
     - STAT_CORRECTED
     - RO
     - sum of corrected-bit counts
   * - 0x074
     - STAT_DEC_FRAMING
     - RO
     - decoder blocks with a framing error
   * - 0x078
     - STAT_ENABLE_LO
     - RO
     - engine enable counter, bits 31:0
   * - 0x07C
     - STAT_ENABLE_HI
     - RO
     - engine enable counter, bits 63:32
   * - 0x080
     - STAT_RETURNED
     - RO
     - return frames sent
   * - 0x084
     - STAT_HINTED
     - RO
     - decoded blocks sent with at least one hinted position
   * - 0x0C0 to 0x0DC
     - DEC_ROW_MAP0 to DEC_ROW_MAP7
     - RW
     - decoder staging, row map of a row-only block
   * - 0x100 to 0x15C
     - LAST_STATUS0 to LAST_STATUS23
     - RO
     - last status record

The statistics counters are 32 bits and stop at their maximum.
STAT_DEC_BLOCKS, STAT_DEC_FAILED, STAT_HALF_ITERS, STAT_CORRECTED,
STAT_DEC_FRAMING and STAT_HINTED take a decoded block at the clock edge
after the one at which its last status beat transfers, STAT_RETURNED takes a
return frame at the clock edge after the one at which its last beat
transfers, and STAT_ENC_BLOCKS takes an encoded block at the edge at which
ENC_DONE is set. The enable counter is 64 bits and adds, in every cycle, the
number of engine stage clock enables that are on. A read of STAT_ENABLE_LO
also copies bits 63:32 into a holding register, which a later read of
STAT_ENABLE_HI returns, so the two reads form one value.

Decoder descriptor
~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - register
     - bits
     - field
   * - DEC_DESC0
     - 1:0
     - row code (0 (64,57), 1 (128,120), 2 (256,239), 3 reserved)
   * - DEC_DESC0
     - 3:2
     - column code
   * - DEC_DESC0
     - 7:4
     - maximum half-iterations, 0 to 8
   * - DEC_DESC0
     - 10:8
     - p, 3 to 5
   * - DEC_DESC0
     - 14:12
     - reduced p, 3 to p
   * - DEC_DESC0
     - 16
     - early termination enable (early exit and zero-iteration exit)
   * - DEC_DESC0
     - 17
     - line skipping enable
   * - DEC_DESC0
     - 18
     - pattern reduction enable
   * - DEC_DESC0
     - 19
     - return enable, a block that ends without success sends a return frame
   * - DEC_DESC0
     - 24:20
     - row shortening, in units of eight positions, 0 to n_r/16
   * - DEC_DESC0
     - 29:25
     - column shortening, in units of eight positions, 0 to n_c/16
   * - DEC_DESC0
     - 30
     - hint enable, the block takes one list from the hint input
   * - DEC_DESC0
     - 31
     - row-only enable, the block holds the rows of the row map only
   * - DEC_DESC1
     - 7:0
     - interleave stride, coprime with the number of lines of the block (not
       used by a row-only block)
   * - DEC_DESC1
     - 15:8
     - interleave offset (not used by a row-only block)
   * - DEC_DESC1
     - 31:16
     - tag
   * - DEC_DESC2
     - 9:0
     - pattern reduction threshold, in failing lines
   * - DEC_DESC2
     - 14:10
     - depth shortening, in units of eight positions, 0 to n_d/16 (ignored
       without a depth code)
   * - DEC_DESC2
     - 20:16
     - skip threshold, in reliability
   * - DEC_DESC2
     - 28:24
     - track count T minus 1, for T from 1 to 32
   * - DEC_DESC2
     - 31:30
     - depth code (0 none, 1 (64,57), 2 (128,120), 3 (256,239))
   * - DEC_DESC3
     - 4h+3:4h
     - alpha of half-iteration h
   * - DEC_DESC4
     - 4h+3:4h
     - beta of half-iteration h

Other bits are ignored on push.

.. list-table:: Row map
   :header-rows: 1

   * - register
     - bits
     - field
   * - DEC_ROW_MAPw, w = 0 to 7
     - k, for k = 0 to 31
     - row 32w + k is listed

The row map is used only by a descriptor with the row-only bit set, and is
pushed with the other decoder staging registers. Like them, DEC_ROW_MAP0 to
DEC_ROW_MAP7 are cleared by a reset and keep their values after a push.

Encoder descriptor
~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - register
     - bits
     - field
   * - ENC_DESC0
     - 1:0
     - row code
   * - ENC_DESC0
     - 3:2
     - column code
   * - ENC_DESC0
     - 14:10
     - depth shortening, in units of eight positions, 0 to n_d/16 (ignored
       without a depth code)
   * - ENC_DESC0
     - 24:20
     - row shortening, in units of eight positions, 0 to n_r/16
   * - ENC_DESC0
     - 29:25
     - column shortening, in units of eight positions, 0 to n_c/16
   * - ENC_DESC0
     - 31:30
     - depth code (0 none, 1 (64,57), 2 (128,120), 3 (256,239))
   * - ENC_DESC1
     - 7:0
     - interleave stride, coprime with the number of lines of the block
   * - ENC_DESC1
     - 15:8
     - interleave offset
   * - ENC_DESC1
     - 31:16
     - tag

Push and refusal
~~~~~~~~~~~~~~~~

A write to DEC_PUSH or ENC_PUSH copies the staging registers into the tail
of the queue, which holds four descriptors. The staging registers keep their
values. The push is accepted or refused in the access phase of the write.
An accepted descriptor is written into the queue at the clock edge after the
one that completes the access phase, and from that edge on it is counted in
QUEUE_LEVEL and can be taken by the input unit or the encoder. APB access
phases are at least two cycles apart, so the next transfer already sees the
descriptor in QUEUE_LEVEL, and a further push is checked against a level
that includes it.

A push is refused, and leaves the queue unchanged, when the queue is full or
a field is invalid:

* a row or column code of 3,
* p outside 3 to 5 (decoder),
* reduced p outside 3 to p, whether or not reduction is enabled (decoder),
* more than eight half-iterations (decoder),
* a row shortening above n_r/16 or a column shortening above n_c/16 of its
  code,
* with a depth code, a depth shortening above n_d/16 of that code,
* with a depth code, more than 65,536 positions (n_r' n_c' n_d'), which
  refuses every 3D descriptor that uses the (256,239) code,
* a stride that is not coprime with the number of lines of the block, which
  is n_c' for a 2D block and n_d' n_c' for a 3D block. Such a stride is even
  or divisible by an odd prime that divides n_c'/8 or, with a depth code,
  n_d'/8 (for example stride 3 with n_c' = 120, stride 5 with n_c' = 200,
  or stride 3 with n_d' = 48). The stride of a row-only descriptor is not
  checked.

A decoder descriptor with the row-only bit set is also refused when

* its return enable is set,
* it selects a depth code,
* it allows more than one half-iteration,
* its row map is empty, or
* its row map lists a row at or above n_c'.

A descriptor without the row-only bit is checked by the rules above alone,
whatever its row map holds.

The interleave takes the stride and the offset modulo n_c', so any stride
and offset up to 255 that pass these checks can be pushed. For example
stride 131 and offset 250 with n_c' = 120 act as stride 11 and offset 10.
A 3D block has at least 1,024 lines, so its stride and offset are used as
pushed.

A refused push sets ERROR.DEC_FULL or ERROR.ENC_FULL when the queue was
full, and ERROR.DEC_INVALID or ERROR.ENC_INVALID when a field was invalid.
Both bits are set when both hold. They are set at the transfer edge of the
write to DEC_PUSH or ENC_PUSH.

.. list-table:: ERROR bits
   :header-rows: 1

   * - bit
     - name
     - set when
   * - 0
     - DEC_FULL
     - a decoder push found the queue full
   * - 1
     - DEC_INVALID
     - a decoder push had an invalid field
   * - 2
     - ENC_FULL
     - an encoder push found the queue full
   * - 3
     - ENC_INVALID
     - an encoder push had an invalid field
   * - 4
     - ENC_FRAMING
     - an encoder input block was short or long

Interrupts
~~~~~~~~~~

.. list-table:: IRQ_STATUS and IRQ_ENABLE bits
   :header-rows: 1

   * - bit
     - name
     - set when
   * - 0
     - DEC_DONE
     - the last status beat of a decoded block was sent
   * - 1
     - DEC_FAIL
     - that block had no success, or for a row-only block, its rows-valid
       bit was clear
   * - 2
     - ENC_DONE
     - the last beat of an encoded block was sent
   * - 3
     - ERROR
     - a bit of ERROR was set

`irq` is high while any bit is set in both IRQ_STATUS and IRQ_ENABLE. A
write of 1 clears a status bit. A bit that is set and cleared in the same
cycle stays set. DEC_DONE, DEC_FAIL and ENC_DONE are set at the clock edge
after the one at which the last beat of the block transfers, so a clear that
completes at the transfer edge itself does not remove them. IRQ_STATUS.ERROR
is set at the edge at which a bit of ERROR is set. `irq` follows IRQ_STATUS
and IRQ_ENABLE in the same cycle.

Last status record
~~~~~~~~~~~~~~~~~~

The register block keeps the status record of the last decoded block, in
the layout of the status beats. LAST_STATUS(2w) holds bits 31:0 of status
beat w and LAST_STATUS(2w+1) holds bits 63:32. The record is replaced at the
clock edge after the one at which the last status beat of a block transfers,
at the same edge at which STAT_DEC_BLOCKS counts it and IRQ_STATUS.DEC_DONE
is set.

Software reads the record starting at LAST_STATUS0. That read copies the
whole record into a shadow and returns its first word, and reads of
LAST_STATUS1 to LAST_STATUS23 return the shadow, so a record that is
replaced during the reads cannot mix two blocks. A new block's record is
seen at the next read of LAST_STATUS0. LAST_STATUS22 and LAST_STATUS23 hold
status beat 11 of a 3D block and are 0 after a 2D block.

Concurrent requests
-------------------

.. list-table::
   :header-rows: 1

   * - requests that meet
     - outcome
   * - the access phase of a push and the input unit or the encoder taking
       a descriptor from the same queue in one cycle
     - both take effect. A push finds the queue full by its level before
       that cycle's removal, so a push to a full queue is refused even when
       a descriptor leaves in the same cycle. An accepted descriptor enters
       the queue one edge later, as given under Push and refusal
   * - the decoder and encoder queues
     - independent; the order between decoder and encoder blocks is free
   * - a block's hint list and its LLR input
     - the list is taken first. The block's first LLR beat waits for the
       list's last beat, as given under Hint input
   * - a hint header that cuts a list and the block that took the list
     - the header is kept for the next block, as given under Hint input
   * - the decoded output and the return output of one block
     - independent; the order of beats between the two streams is free, and
       the block's buffer is freed when both are sent
   * - a row-only block and the blocks before and after it
     - independent. A row-only block reads and writes only its listed rows,
       and a block of any other mode decodes as it would without it
   * - a 3D block and the 2D blocks before and after it, on the decoder or
       the encoder
     - independent, with no drain between them. Each block decodes or
       encodes as it would without the others, and blocks leave in the order
       in which they started
   * - a read of the last status record while it is replaced
     - the shadow rule above decides. A read of LAST_STATUS0 in the cycle of
       the replacement returns the old record
   * - a read of a statistics counter while it counts
     - returns the value before that cycle's count
   * - a write of 1 to an IRQ_STATUS or ERROR bit in the cycle in which
       the bit is set again
     - the bit stays set
   * - writes of a staging register and a push
     - APB carries one transfer at a time, so they cannot meet
