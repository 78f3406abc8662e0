Decoding rules
==============

This chapter fixes every rule that the RTL and the fixed-point model share
bit for bit. The RTL is correct when it produces the same decisions,
extrinsics, reports, status records and enable counts as these rules. Ports,
registers and stream formats are in the interface chapter.

Component codes
---------------

Rows, columns and the depth lines of a 3D block use one of three extended
BCH codes. The descriptor chooses the code of each dimension separately.

.. list-table::
   :header-rows: 1

   * - code field
     - n
     - k
     - t
     - d
     - field
     - field polynomial
   * - 0
     - 64
     - 57
     - 1
     - 4
     - GF(2^6)
     - x^6 + x + 1
   * - 1
     - 128
     - 120
     - 1
     - 4
     - GF(2^7)
     - x^7 + x^3 + 1
   * - 2
     - 256
     - 239
     - 2
     - 6
     - GF(2^8)
     - x^8 + x^4 + x^3 + x^2 + 1

Code field 3 is reserved. The depth code field of a descriptor holds the
code field plus one, and its value 0 selects no depth code. The primitive
element alpha is the root x of the field polynomial. Field elements are
m-bit vectors, bit i holding the coefficient of x^i.

A line of length n has positions 0 to n-1. Positions 0 to k-1 hold data,
positions k to n-2 hold the BCH parity and position n-1 holds the extension
bit. Position j below n-1 is mapped to the field element

    X(j) = alpha^(n-2-j)

so position 0 is the coefficient of the highest power of the codeword
polynomial. The BCH generator polynomial is the minimal polynomial of alpha
for t=1 and the product of the minimal polynomials of alpha and alpha^3 for
t=2. Encoding is systematic: the parity is the remainder of the data
polynomial times x^(n-1-k) divided by the generator. The extension bit makes
the parity of all n bits even. A line is a codeword when its syndromes are
zero and its parity is even.

Shortened codes
---------------

A descriptor can shorten the row code, the column code and the depth code
separately. A code shortened by s drops the first s data positions of its
parent code. They are known zeros and are neither sent, stored nor decoded.
The descriptor gives s in units of eight positions, from 0 to n/16 units,
so s runs from 0 to n/2.

.. list-table::
   :header-rows: 1

   * - parent code
     - shortening field
     - n' = n - s
     - k' = k - s
   * - (64,57)
     - 0 to 4
     - 64 to 32
     - 57 to 25
   * - (128,120)
     - 0 to 8
     - 128 to 64
     - 120 to 56
   * - (256,239)
     - 0 to 16
     - 256 to 128
     - 239 to 111

A shortened line has positions 0 to n'-1. Positions 0 to k'-1 hold data,
positions k' to n'-2 the BCH parity and position n'-1 the extension bit.
Position j below n'-1 maps to

    X(j) = alpha^(n'-2-j)

which is the map of the parent code with the dropped positions removed.
Every rule of this chapter that names n, k, a position or X(j) applies to a
shortened line with n', k' and this map. Encoding, the syndromes, the
extension parity, the least reliable positions and the changed sets are
therefore formed over the n' positions of the line. The minimum distance d
is that of the parent code, and so are d_r, d_c and d_d of the erasure
overload rules. A shortening of 0 gives the parent code unchanged.

The block of a shortened descriptor is an array of n_c' rows by n_r'
columns, where n_r' and n_c' are the shortened lengths of the row and the
column code. Rows 0 to k_c'-1 and columns 0 to k_r'-1 hold the user data.
Rows and columns are numbered in these shortened coordinates in every rule,
map and count.

Third dimension
---------------

A descriptor with a depth code describes a 3D block of n_d' planes, each an
array of n_c' rows by n_r' columns, where n_d' and k_d' are the length and
the dimension of the depth code after shortening. The interface chapter
gives the limits of the shape (section Three-dimensional blocks). Every
position lies on three lines, one of each dimension.

.. list-table:: Lines through position (z, r, c)
   :header-rows: 1

   * - line
     - code
     - position of (z, r, c) in the line
   * - row (z, r)
     - row code
     - c
   * - column (z, c)
     - column code
     - r
   * - depth line (r, c)
     - depth code
     - z

A depth line therefore holds its data in planes 0 to k_d'-1, its BCH parity
in planes k_d' to n_d'-2 and its extension bit in plane n_d'-1. Planes,
rows and columns are numbered in shortened coordinates, and row (z, r) is
flat row z n_c' + r. The minimum distance of the parent depth code is d_d.
Every code of an accepted 3D block has d = 4.

A 3D block is a codeword when every row, column and depth line is a
codeword of its code. The encoder places the user data in planes below
k_d', rows below k_c' and columns below k_r'. It encodes the data rows of
every data plane, then every column of every data plane, and then every
depth line (r, c) of the block. The three codes are linear and systematic,
so this order gives the same codeword as any other.

The rules of this chapter that name rows and columns apply to the rows
(z, r) and columns (z, c) of a 3D block, and the rules for depth lines are
given where they differ. A block without a depth code is a 2D block and
follows every rule as written for two dimensions.

Syndromes
---------

For a hard line y the syndromes and parity are

    S1 = sum over j < n-1 of y(j) X(j)

    S3 = sum over j < n-1 of y(j) X(j)^3   (t=2 only)

    P  = y(0) xor y(1) xor ... xor y(n-1)

The formatter, the engines and the convergence controller all use these
definitions.

Soft input
----------

Channel values R and stored extrinsics E are 6-bit two's complement numbers
in the range -31 to 31. In half-iteration h the soft input of a position is

    R'(j) = sat(R(j) + E(j))

where sat clamps to -31..31 and E is the extrinsic written by half-iteration
h-1 (zero in half-iteration 0). The hard decision is y(j) = 1 when R'(j) < 0
and 0 otherwise, so a value of 0 decides bit 0. The reliability is
r(j) = abs(R'(j)), from 0 to 31. The channel hard decision c(j) is taken in
the same way from R alone.

Least reliable positions
------------------------

The sorter orders every position of the line, the extension position
included, by the pair (r(j), j) and keeps the first five, L0 to L4. Among
equal reliabilities the lower position comes first. A descriptor's p from 3
to 5 uses L0 to L(p-1).

Test patterns
-------------

There are 2^p test patterns, numbered i = 0 to 2^p - 1. Pattern i flips Lk
for every bit k that is set in i. Pattern 0 flips nothing. A flip of the
extension position changes no syndrome and is overwritten by the extension
bit recomputation below, so a pattern that differs from another only in a
flip of n-1 gives the same candidate.

The syndrome of pattern i is the syndrome of the hard line XORed with X(Lk)
(and X(Lk)^3 for t=2) for every flipped Lk below n-1.

Solver
------

The solver returns a set of at most t error positions below n-1, or failure.

For t=1: S1 = 0 gives the empty set. Otherwise the set is the one position
j with X(j) = S1. Every non-zero element names a position of the parent
code, so the solver fails for t=1 only on a shortened line (see below).

For t=2:

* S1 = 0 and S3 = 0 give the empty set.
* S1 = 0 and S3 != 0 is a failure.
* S1 != 0 and S3 = S1^3 give the one position with X(j) = S1.
* Otherwise let c = S3 / S1^3 + 1. When the trace of c is 1 the solver
  fails. When it is 0, y^2 + y = c has two roots y0 and y0 + 1, and the
  error locators are S1 y0 and S1 (y0 + 1). The set is the two positions
  they name.

The two locators are distinct and non-zero, because c is not zero, and every
non-zero element of GF(2^8) names a position of the parent code.

A locator names a position of a line only when its logarithm is at most
n'-2. A locator whose logarithm is above n'-2 points at a dropped position
of a shortened line, and the pattern then fails, for t=1 and for either
locator of t=2. A line of the parent code has n'-2 = 2^m - 2, so its
solver never fails in this way.

Candidates and metrics
----------------------

A pattern whose solver does not fail gives a valid candidate x. Positions
below n-1 take the hard decision with the pattern's flips and the solver's
corrections applied (a correction on a flipped position cancels the flip).
The extension bit is then recomputed so that x has even parity. The changed
set of a candidate is the set of positions where x differs from y. It holds
at most eight positions: up to five flips, up to two corrections and the
extension position. The candidate metric is

    M(x) = sum over the changed set of r(j)

which is at most 248 and fits the 8-bit metric without saturation. An error
in the extension position alone is corrected by pattern 0.

Decision
--------

The decision D is the valid candidate of least metric. Among equal metrics
the candidate of the lowest pattern index wins. The decision metric is
written MD.

When no pattern gives a valid candidate, the line has no valid candidate. Its
decision is the hard line y, and every position uses the beta rule below.

Competitors
-----------

The competitor metric of position j is the least metric among the valid
candidates whose bit j differs from D(j). When no valid candidate differs
from D at j, the position has no competitor. The competitor is exact for
every position. Candidates that are equal words are counted like any other
candidate, which does not change a minimum.

Extrinsic
---------

Let d(j) be +1 when D(j) = 0 and -1 when D(j) = 1. Alpha and beta are the
entries of the descriptor's tables for the current half-iteration, a and b,
each from 0 to 15. Alpha has its binary point before bit 3, so its value is
a/16. Beta has its binary point after bit 0 and one bit of scale, so its
value is 2b in extrinsic units.

For a position with a competitor of metric MC:

    v = (MC - MD) d(j) - R'(j)

    W(j) = sat(floor((a v + 8) / 16))

For a position without a competitor, and for every position of a line with
no valid candidate:

    W(j) = 2 b d(j)

The intermediate values are exact: v lies in -279..279 and a v in
-4185..4185. Floor rounds towards minus infinity, so the RTL takes an
arithmetic right shift by four.

Line skipping
-------------

A line is eligible for skipping when its hard decision y is a codeword and
its least reliability r(L0) is at or above the descriptor's skip threshold.
When skipping is enabled, an eligible line is skipped: it runs no test
pattern, its decision is y, and W(j) = 2 b d(j) for every position. Skipping
applies in every half-iteration, the first included.

Engine report
-------------

For every line the engine reports:

.. list-table::
   :header-rows: 1

   * - field
     - value
   * - codeword
     - the line was skipped or has a valid candidate, so its decision is a
       codeword
   * - skip_eligible
     - the skipping condition above holds, whether or not skipping is
       enabled
   * - skipped
     - the line was skipped
   * - diff_count
     - the number of positions where D differs from the channel hard
       decision c

Half-iterations
---------------

Half-iteration 0 decodes rows. In a 2D block half-iterations alternate
between rows and columns. In a 3D block they cycle through rows, columns
and depth lines, so half-iteration h decodes rows when h mod 3 is 0,
columns when it is 1 and depth lines when it is 2. Half-iteration h uses
entry h of the alpha and beta tables (bits 4h+3 to 4h of the table word).
Every position of the array is decoded in every half-iteration, because the
lines of one dimension cover the array. The decisions of half-iteration h
replace the stored decisions of every position, and its extrinsics become E
of half-iteration h+1, whatever the dimension of h+1. The extrinsics of the
last half-iteration that the descriptor allows are not stored, unless the
descriptor enables the return, because the return frame may need them.

Convergence
-----------

After half-iteration h, a row, column or depth line is valid when the
decisions stored after h form a codeword of its code. The lines of the
dimension just decoded are valid exactly when the engine reported a
codeword. The lines of the other dimensions are checked from their
syndromes, which the convergence controller accumulates from the decisions
as they are written. The block has converged when every line of every
dimension is valid. The number of failing lines is the number of invalid
rows plus the number of invalid columns, plus the number of invalid depth
lines in a 3D block.

With early termination enabled, the block stops after the first
half-iteration at which it has converged. Otherwise it runs the maximum
number of half-iterations of its descriptor.

Zero-iteration exit
-------------------

During loading the formatter checks every row, every column and every
depth line of the channel hard decisions. When all are codewords and early
termination is enabled, the block runs no half-iteration and leaves with
the channel hard decisions. A block whose descriptor allows zero
half-iterations leaves in the same way, whatever the check found.

Pattern reduction
-----------------

With pattern reduction enabled, once the number of failing lines after a
half-iteration is at or below the descriptor's reduction threshold, every
later half-iteration of the block uses the reduced p instead of p. The rule
counts every dimension of the block, so after a row half-iteration the
failing columns and depth lines keep reduction off even when every row
decoded to a codeword.

Erasure hints
-------------

A block whose descriptor enables hints, and whose hint list matches its tag,
is loaded with the records of that list (see the interface chapter,
section Hint input). Line i of the block on the LLR input, counted from 0 in
arrival order, was read from track i mod T, and its position j lies at

    L = (i div T) n_r' + j

along that track, where T is the descriptor's track count. In a 3D block i
runs over the n_d' n_c' lines of the frame, and L stays below 65,536
because the block holds at most 65,536 positions. A record with track mask
M and interval first to last erases position j of line i when bit (i mod T)
of M is set and first <= L <= last. A record whose first L
is above its last erases nothing, and mask bits at and above T have no
effect. The lanes that the LLR input ignores (lanes 8 to 15 of the last
beat of a line when n_r'/8 is odd) lie past the line and are never hinted.

A hinted position is an erased position. It enters the array as R = 0 with
hard decision 0, and it counts in the erasure count, in the heavy, stuck and
dead line rules and in the overload check exactly as a position whose
erasure flag is set. A position that is both hinted and flagged counts once.
The hinted-position count of the status is the number of positions that
arrived on the input, that a record erases and whose erasure flag is clear.
Positions that complete a short block are erasures by the framing rule and
are not counted as hinted.

A block without hints, or whose list did not match, is loaded exactly as
without this feature.

Erasures and erasure overload
-----------------------------

An erased symbol enters the array as R = 0. A short block is completed with
erased symbols. The erasure count of the status is the number of erased
positions of the block.

The overload check peels the erasures that the line codes can resolve, in
two passes over the rows and two over the columns:

1. A row is heavy when it holds at least d_r erasures, where d_r is the
   minimum distance of the row code.
2. For every column, h(c) is the number of its erasures that lie in heavy
   rows. A column is stuck when h(c) is at least d_c, the minimum distance
   of the column code.
3. A row is dead when at least d_r of its erasures lie in stuck columns.
4. For every column, e(c) is the number of its erasures that lie in dead
   rows. A column is dead when e(c) is at least d_c.
5. The block is in erasure overload when at least d_r columns are dead.

The erasures of a row that is not heavy can be resolved by decoding that
row, which is why only erasures in heavy rows are counted against the
columns. A heavy row that is not dead has its erasures in columns that are
not stuck resolved by those columns, and fewer than d_r are left for the row
code. A stuck column that is not dead holds fewer than d_c erasures in dead
rows, so it is resolved once the other heavy rows are. A dead column needs
at least d_c dead rows, so an overload always has at least d_c dead rows and
d_r dead columns.

A single fully erased row makes h(c) = 1 in every column and is not an
overload. Eight fully erased rows of a (256,239)-squared block make all
eight rows and every column dead. Erasures scattered over several rows and
columns, each alone in its crossing line, make no column stuck. Heavy rows
whose erasures are staggered, so that only one of them holds d_r erasures
in stuck columns, leave one dead row and no dead column, which is not an
overload.

An overloaded block never reports success. In addition to the invalid
lines, its failing maps mark the dead rows and the dead columns. Heavy rows
and stuck columns that are not dead are not marked.

Erasure overload of a 3D block
------------------------------

A 3D block peels its erasures over three dimensions, with d_r, d_c and d_d
the minimum distances of the row, column and depth codes. Its check
replaces the rule of the previous section.

1. A row is heavy when it holds at least d_r erasures.
2. A column is stuck when at least d_c of its erasures lie in heavy rows. A
   depth line is stuck when at least d_d of its erasures lie in heavy rows.
3. A row is dead when at least d_r of its erasures lie at positions whose
   column and depth line are both stuck.
4. A column is dead when at least d_c of its erasures lie in dead rows. A
   depth line is dead when at least d_d of its erasures lie in dead rows.
5. The block is in erasure overload when at least d_c d_d rows, at least
   d_r d_d columns and at least d_r d_c depth lines are dead.

A nonzero codeword of the block whose support lies in the erasures cannot
be told apart from the all-zero decision. Every line through that support
is dead, and the support meets at least d_c d_d rows, d_r d_d columns and
d_r d_c depth lines, so the rule never misses such a codeword. With d = 4
in every dimension, the thresholds of step 5 are 16 lines of each
dimension.

One fully erased plane makes its rows heavy and its columns stuck, but
every depth line holds only one of its erasures, so no row is dead and the
block is not in overload. The depth half-iteration resolves the plane. An
erased box of four planes by four rows by four columns makes its 16 rows,
16 columns and 16 depth lines dead and is an overload. Random erasures at
about 2.5% of a 40 x 40 x 40 block leave about 28 lines of each dimension
with four or more erasures. The heavy rows are then so sparse that a column
or depth line is rarely stuck, and the block is normally not in overload.

An overloaded 3D block never reports success, and its status reports the
dead lines (section Status of a 3D block).

Row-only re-decode
------------------

A row-only block holds the m rows that its row map lists, which arrive as
lines in increasing row order (see the interface chapter, section Row-only
blocks). It is decoded by its row code alone. The rules below replace those
of the other sections where they differ, and every other rule applies
unchanged. Rows that the map does not list take no part in the block.

During loading the formatter checks every listed row of the channel hard
decisions against the row code and counts the erasures of every listed row.
Column syndromes and column erasures are not counted, no column is stuck,
and the block is never in erasure overload. A listed row is dead when it
holds at least d_r erasures, with a hinted position counted as an erasure
and a position both hinted and flagged counted once. A dead row fails
whatever its decisions are, because an erased row decodes to a codeword of
the decoder's own choosing.

With early termination enabled, a block whose listed rows are all codewords
at loading and none of which is dead runs no half-iteration and leaves with
the channel hard decisions. A block whose descriptor allows zero
half-iterations leaves in the same way, whatever the check found. Otherwise
the block runs exactly one half-iteration, half-iteration 0 over the listed
rows, with entry 0 of the alpha and beta tables, the descriptor's p and line
skipping as in other blocks. Its extrinsics are not stored, as for any last
allowed half-iteration, and no column half-iteration follows.

After the block, a listed row is valid when its decisions form a codeword of
the row code and it is not dead. The decisions are those of half-iteration 0,
or the channel hard decisions when no half-iteration ran. The rows-valid bit
is set when every listed row is valid. A row-only block never reports
success, because its decisions are not a product codeword.

Hints apply as in other blocks (section Erasure hints), with line i counted
over the m lines of the block.

.. list-table:: Status of a row-only block
   :header-rows: 1

   * - field
     - rule
   * - success, erasure_overload, return_frame
     - 0
   * - row_only
     - 1
   * - rows_valid
     - every listed row is valid
   * - half_iters
     - 0 or 1
   * - fail_row_map, fail_row_count
     - the listed rows that are not valid, and their number
   * - fail_col_map, fail_col_count
     - 0
   * - corrected_bits
     - the number of positions of the listed rows whose output decision
       differs from the channel hard decision
   * - erasure_count
     - the number of erased positions of the listed rows
   * - enable_cycles
     - as under Engine enable count, 0 when no half-iteration ran
   * - tag, framing_error, hint_framing, hint_mismatch, hinted_count
     - as for any block

Status
------

.. list-table::
   :header-rows: 1

   * - field
     - rule
   * - success
     - the block converged after its last half-iteration (or at loading,
       with zero half-iterations) and is not in erasure overload. A
       row-only block never succeeds
   * - half_iters
     - the number of half-iterations run
   * - corrected_bits
     - the number of positions of the whole array whose output decision
       differs from the channel hard decision, which is the sum of the
       diff_count reports of the last half-iteration, or 0 when no
       half-iteration ran
   * - fail_row_map, fail_col_map
     - the invalid lines after the last half-iteration (or at loading),
       plus the dead rows and dead columns of an overloaded block
   * - fail_row_count, fail_col_count
     - the number of bits set in each map
   * - fail_depth_count, fail_plane_map
     - 0 (see Status of a 3D block)
   * - depth
     - the descriptor selects a depth code
   * - erasure_count, erasure_overload
     - as above
   * - framing_error
     - the block was short or long on the input stream
   * - return_frame
     - the descriptor enables the return and success is clear, so the block
       sends a return frame
   * - enable_cycles
     - the engine enable count of the block, defined below
   * - hint_framing
     - the block's hint list was cut, had a count above 8 or a missing or
       early `tlast`
   * - hint_mismatch
     - the block enables hints and the header at the hint input carried
       another tag, so the block was loaded without hints
   * - hinted_count
     - the number of hinted positions, as defined under Erasure hints
   * - row_only
     - the descriptor sets the row-only bit
   * - rows_valid
     - every listed row of a row-only block is valid (section Row-only
       re-decode), 0 for other blocks

Status of a 3D block
--------------------

A 3D block sets the depth bit of its status, and its failing lines are
reported by the rules below instead of those of the failing maps and counts
above. Every other field follows section Status. A line is failing when it
is invalid after the last half-iteration or, after zero half-iterations,
when it is not a codeword of the channel hard decisions.

.. list-table::
   :header-rows: 1

   * - field
     - rule
   * - fail_row_count
     - the number of failing rows (z, r)
   * - fail_col_count
     - the number of failing columns (z, c)
   * - fail_depth_count
     - the number of failing depth lines (r, c)
   * - fail_row_map
     - bit r is set when row (z, r) fails in some plane z
   * - fail_col_map
     - bit c is set when column (z, c) fails in some plane z
   * - fail_plane_map
     - bit z is set when plane z holds a failing row or a failing column

A 3D block in erasure overload reports its dead lines in place of its
failing lines. Its counts are the numbers of dead rows, dead columns and
dead depth lines, its row and column maps are the projections of the dead
rows and dead columns, and its plane map marks the planes that hold a dead
row or a dead column. Its success bit is 0.

The maps of a 3D block are projections, so they locate a failure only to
within them. Failing rows (2, 5) and (9, 17) set row map bits 5 and 17 and
plane map bits 2 and 9, which fit four rows, and the maps of eight failing
rows fit up to 64. The maps are therefore diagnostic only. A failing 3D
block is rewritten whole, and never as a row-only block, which is always
2D.

Return frame
------------

A block whose return_frame status bit is set returns one value T for every
position of its array. With H half-iterations run, T is the sum of the
extrinsics of the last two half-iterations run:

    T = sat(W_(H-1) + W_(H-2))

where sat saturates to -31..31 and W_h is W of half-iteration h at the same
position, as defined under Extrinsic and Line skipping. A half-iteration
that did not run contributes 0, so after zero half-iterations every T is 0
and after one T is W of half-iteration 0. After two or more half-iterations
of a 2D block the two terms are the last row and the last column
half-iteration. In a 3D block they are the last two dimensions decoded, so
after three half-iterations T is the sum of the column and the depth
half-iteration, and after four that of the depth and the row
half-iteration. No value of an earlier
block or of an unwritten memory ever enters T. A block that succeeds
returns nothing, whatever its return enable.

The frame carries T in channel order, with line i of the frame holding the
row, or the flat row of a 3D block, that line i of the LLR input fills
(section Interleave).

Interleave
----------

Line i of a block on a stream, counted from 0, is row
(offset + stride i) mod n_c', where n_c' is the column code length after
shortening. Line i of a 3D block is flat row (offset + stride i) mod
n_d' n_c', which is row (z, r) for flat row z n_c' + r. A row-only block
has no interleave (section Row-only re-decode). The stride must be coprime
with the number of lines (n_c', or n_d' n_c' in a 3D block), so every line
is written once. For the parent lengths that means an odd stride. For a
shortened n_c' the stride must also not be divisible by any odd prime that
divides n_c'/8 (for example 3 for n_c' = 120, or 5 for n_c' = 200), and in
a 3D block by none that divides n_d'/8.

Engine enable count
-------------------

Each engine has four stages (A intake, B patterns, C competitors, D output)
behind their own clock gates, and a half-iteration runs in slots of

    S = max(n'/8, 2^p)

cycles, where n' is the length of the lines being decoded (shortened or
not) and p the number of least reliable positions in use. A half-iteration
over L lines (n_c' rows or n_r' columns) has ceil(L/16) slots. Engine e takes
line 16g + e in slot g when that line exists, and that line starts gS cycles
after the first line start of the half-iteration. When L/8 is odd, engines 8
to 15 have no line in the last slot, and their stages are not enabled for
it.
Stage X of the line, numbered 0 for A to 3 for D, starts X(S + 16) cycles
after its line start, that is X(S + 16) + gS cycles after the first line
start of the half-iteration. From its start the stage is enabled for W_X
cycles, in [start, start + W_X). The window holds the work of the stage on
the line and the cycles in which its pipeline drains.

.. list-table::
   :header-rows: 1

   * - stage
     - work on one line
     - W_X
   * - A
     - n'/8 input beats, base syndrome and reliability sort
     - n'/8 + 5
   * - B
     - 2^p patterns through the solver, extension check, metric, best
       candidate and minimum table
     - 2^p + 11
   * - C
     - candidate scan over 2^p patterns and table copy of n'/8 words
     - max(2^p + 2, n'/8 + 1)
   * - D
     - n'/8 output beats and the report
     - n'/8 + 5

A stage's clock enable is on in the union of the windows of the lines that
use it. Stages A and D work on every line. Stages B and C work on every line
that is not skipped. Because W_B and W_C can exceed S, the windows of two
lines in consecutive slots can overlap, and a cycle in two windows is
counted once.

For one stage of one engine in one half-iteration, let W be its window
length and the lines that use the stage be in slots g(1) < g(2) < ... < g(u).
Its enabled cycles are

    W + sum over i < u of min((g(i+1) - g(i)) S, W)

and 0 when u = 0. The enable count of a block is the sum over its
half-iterations, engines and stages, and a block that runs no half-iteration
counts 0. The global counter of the register block is the sum over blocks.

In the half-iteration of a row-only block only the groups of sixteen rows
that hold a listed row are dispatched. They take consecutive slots in
increasing row order, the k-th such group in slot k, so their lines start kS
cycles after the first line start. Engine e has a line in the slot of group
g only when row 16g + e is listed, and its stages are not enabled for a slot
in which it has no line. The count above applies with the slots numbered in
this way. A map of every row gives the count of a row half-iteration of the
whole block.

A 3D block dispatches its lines as given in the table below, and the count
above applies with these slots. Rows and columns are taken plane by plane,
in groups g of sixteen lines of one plane, so no group crosses a plane.
When n_c'/8 (rows) or n_r'/8 (columns) is odd, engines 8 to 15 have no line
in the last slot of every plane. Depth lines are taken in groups (g, s) for
g below n_c'/2 and s below n_r'/8, with g outer, and every engine has a
line in every slot.

.. list-table::
   :header-rows: 1

   * - half-iteration
     - n'
     - slots
     - slot of the group
     - line of engine e
   * - rows
     - n_r'
     - n_d' ceil(n_c'/16)
     - z ceil(n_c'/16) + g
     - row (z, 16g + e), when 16g + e < n_c'
   * - columns
     - n_c'
     - n_d' ceil(n_r'/16)
     - z ceil(n_r'/16) + g
     - column (z, 16g + e), when 16g + e < n_r'
   * - depth lines
     - n_d'
     - (n_c'/2)(n_r'/8)
     - g (n_r'/8) + s
     - depth line (2g + e div 8, 8s + e mod 8)
