Soft reads and calibration rules
================================

The soft read, threshold sweep, neighbor read and LLR calibration steps are computed in integers, so the reference model
and the RTL must give the same reads, offsets and tables bit for bit. This page gives those rules and is part of the
interface specification. The reference model implements exactly these rules, and its self-test checks them.

Soft reads
----------

A soft step of ``reads`` reads (3, 5 or 7) reads the page at a center and at the center plus ``delta * k`` on all four
offset slots, with ``k`` = 0, +1, -1, +2, -2, +3, -3 for read index 0 to 6. The step's ``delta`` field is a signed 8-bit
value. Every offset saturates to -128 to 127. A hard retry leaves its page read in the context's buffer as read 0 of such a
series, centered at the offsets it read at.

A soft step with ``extend`` set extends the reads the context holds when all of these hold:

* the context holds a buffer of ``h`` page reads of the job's page, with ``1 <= h < reads``,
* ``h`` is 1, or the held reads were taken with the same ``delta``,
* on every slot ``k``, ``2 * |offset[k] - center[k]| < |delta|``, where ``offset`` is the context's current offset and
  ``center`` the held reads' center.

It then reads indices ``h`` to ``reads - 1`` around the held center and folds them in. Otherwise it reads indices 0 to
``reads - 1`` around the context's current offsets into a cleared buffer. With a bias of 1 per failed decode and a delta of
8, a hard retry followed by extending soft 3, 5 and 7 steps reads 1 + 2 + 2 + 2 = 7 times in all. With a bias of 2 and a
delta of 6, the soft 5 step finds the offsets 4 away from the center and reads 5 times afresh, and the soft 7 step extends
those with 2 reads around the new center.

The budget check of a step counts only the reads the step issues. A rerun after a short or long packet reads all
``reads`` indices around the same center into a cleared buffer, and the budget check counts all of them. A hard or soft
step that takes its failure target after a second short or long packet leaves the buffer without reads and without a
tally, so the next soft step reads afresh and a calibration step finds no decoded buffer.

Every read of a soft series is a page read of the job's own page, so each one is classified as erased or all-zero, and a
fail status on any of them is a dead-die escalation. The first abnormal response ends the step as in the interface
specification, section Step programs.

A soft step decodes with the LLR table named in its ``llr`` field and with ``reads`` as the read count of the channel hard
decision. With ``neighbor`` set, the class of a cell is ``8 * n + bin``, where ``n`` is the cell's neighbor bit (below).
Unless a neighbor step has succeeded since the job's last sweep or RAID step, ``n`` is 0. Table 7 uses the buffer's
calibrated table. A buffer that has none decodes with the static table of its read count (table 5 with ``neighbor`` set).

Threshold sweep
---------------

A sweep step releases the context's buffers and sweeps each threshold ``k`` whose bit is set in ``threshold mask`` and
that the page type uses (lower: slots 0 and 1, middle: 0 to 2, upper: 0 and 1). It also drops the neighbor bits of an
earlier neighbor step. The thresholds are swept in increasing ``k``. Threshold ``k`` is read as 16 level senses of its
read level (interface specification, section Read descriptors), sense ``i`` (0 to 15) at offset ``o[k] + step * (i -
8)``, saturated to -128 to 127. ``step`` is the unsigned ``sweep step`` field. Each sense carries its offset in slot 0 and
zero in slots 1 to 3. A level sense is never classified as erased or all-zero, but a fail status on one is a dead-die
escalation, because it is a read of the job's own wordline. The budget check counts all 16 senses of every swept threshold.

The sample of sense ``i`` is its count of one cells, ``c[i]``, 16 bits. The valley fit of one threshold works on these
values:

.. list-table::
   :header-rows: 1

   * - value
     - rule
     - width
   * - ``h[i]``, i = 0 to 14
     - ``c[i + 1] - c[i]``, or 0 when that is negative
     - 16 bits unsigned
   * - ``m``
     - index of the smallest ``h``, by compare tree, the lower index winning a tie
     - 4 bits
   * - ``a``, ``b``, ``d``
     - ``h[m - 1]``, ``h[m]``, ``h[m + 1]``
     -
   * - curvature ``C``
     - ``a + d - 2 b`` (never negative, because ``b`` is the smallest)
     - 18 bits unsigned
   * - numerator ``u``
     - ``a - d`` (``|u| <= C``)
     - 17 bits signed
   * - fraction ``q``
     - ``floor(16 |u| / (2 C))``, 0 to 8, from four steps of a restoring shift-subtract divider
     - 4 bits
   * - position ``P``
     - valley position in bins with 4 fraction bits, 0 to 224
     - 8 bits unsigned

``P`` depends on the case:

1. ``m`` is 0 or 14: the valley is at an edge. ``P = 16 m``, and the trace result of the step is *sweep valley at an
   edge*.
2. ``C <= FLAT_LIMIT``: the valley is flat. With ``r`` the number of consecutive bins from ``m`` upward that equal ``b``
   (at least 1), ``P = 16 m + 8 (r - 1)``.
3. Otherwise ``P = 16 m + q`` when ``u >= 0`` and ``16 m - q`` when ``u < 0``.

The divider starts with the remainder ``|u|`` and the divisor ``2 C`` (19 bits). Each step doubles the remainder, and when
it is at least the divisor it subtracts the divisor and shifts in a quotient bit of 1, otherwise 0. Bin ``i`` lies between
senses ``i`` and ``i + 1``, so its middle is ``i - 7.5`` steps from the old offset. The new offset is

``o[k] := sat(o[k] + floor((step * (2 P - 240) + 16) / 32))``

with an 8 x 9-bit signed product and ``sat`` to -128 to 127, so the rounding is half up. For example, with ``h[4..6]`` =
40, 10, 20 the curvature is 40, ``u`` is 20, ``q`` is 4 and ``P`` is 84. At an old offset of -7 and a step of 6 the new
offset is ``-7 + floor((6 * (-72) + 16) / 32)`` = -20.

The 15 bins of a flat valley are seldom exactly equal, so the flat rule takes effect only with ``FLAT_LIMIT`` above 0.
At its reset value of 0 the parabola is used for every valley that is not at an edge.

A sweep step with no valley at an edge writes *sweep done* and goes on to the next step of the program. A sweep with a
valley at an edge on any threshold writes *sweep valley at an edge* and takes its failure target, so the program can sweep
again around the new offset. Every swept offset is replaced in both cases. The top page has no swept threshold. A sweep
that sweeps no threshold issues no sense, counts as started, writes *sweep done* and goes on to the next step.

Neighbor read
-------------

A neighbor step releases the context's buffers and senses read level 4 of wordline + 1 at offset 0 (all four slots 0). The
sensed bit is the cell's neighbor bit ``n``, so ``n`` is 1 where the neighbor is in state 0 to 3 and disturbs the cell
less. An unprogrammed neighbor reads as all ones. The read is neither classified nor a read of the job's own page, so a
fail status on it, or a second short or long packet, takes the failure target. A good read writes *reads done, no
decode* and goes on to the next step. On wordline 4095 the step issues no read and sets every neighbor bit to 1. It
still counts as started, writes *reads done, no decode* and goes on to the next step.

LLR calibration
---------------

The last decode of a buffer leaves a tally in the LLR mapper, per class ``c``: ``N[c]``, the cells of that class, and
``K[c]``, the cells whose final-pass decision is 1. Cells whose bitline is set in the job's defect slot are left out. The
calibration step computes, for each of the 16 classes:

.. list-table::
   :header-rows: 1

   * - value
     - rule
     - width
   * - ``x0``, ``x1``
     - ``N[c] - K[c] + 1`` and ``K[c] + 1`` (smoothing constant 1)
     - 17 bits unsigned
   * - ``lg(x)``
     - ``32 e + T[f]``, where ``e`` is the position of the leading one of ``x`` and ``f`` the four bits below it
       (missing bits are 0)
     - 10 bits unsigned, 5 fraction bits
   * - ``D``
     - ``lg(x0) - lg(x1)``
     - 11 bits signed
   * - magnitude
     - ``min(15, floor((3 |D| + 32) / 64))``
     - 4 bits
   * - LLR
     - the magnitude with the sign of ``D``
     - 5 bits signed

The mantissa table ``T[f] = floor(32 log2(1 + f / 16) + 0.5)`` is, for ``f`` = 0 to 15: 0, 3, 5, 8, 10, 13, 15, 17, 19, 21,
22, 24, 26, 27, 29, 31. The scale is 1.5 table units per bit of log-ratio, the same scale that gives the static hard table
its entries of 10 at a raw bit error rate near 1 %. Rounding acts on the magnitude, so a class and its complement get
opposite entries, and an empty class gets 0. For example, ``N = 100`` and ``K = 10`` give ``lg(91) = 207``, ``lg(11) =
111``, ``D = 96`` and an LLR of 5.

The table belongs to the buffer and replaces any earlier calibrated table of it. It stays with the buffer through later
loads until a sweep, a neighbor step or the end of the job releases the buffer. The step writes *LLR calibration done*,
then decodes the buffer again with the new table and its own iteration limit, in the class mode (plain or neighbor) of
the decode that left the tally. That decode writes its own trace entry, so a calibration step writes two. A failed
calibration decode biases the offsets like any failed decode, and its tally can be calibrated again. A calibration step
of a context without a decoded buffer is not started and writes no trace entry. It takes its failure target.

Firmware settings of the stressed set
-------------------------------------

The recovery target is measured on the stressed set of the specification, 300 pages that hard decoding at the default
thresholds fails and the floating-point decoder corrects from ideal 7-read input. The set, its selection and the bound
decoder are fixed. What firmware chooses is the decoder arithmetic in ``DEC_OFFSET``, the soft tables and the step
program, and the target runs use the settings below.

The decoder runs with offset 0 and both *scale* and *fine* set (``DEC_OFFSET`` = 0x30). We measured the arithmetic alone
by decoding every page of the set from the bound's own input, 7 reads at the page's best offsets with delta 6 and the die's
erfc table rounded to 5 bits, in the bit-exact decoder with 30 iterations:

.. list-table::
   :header-rows: 1

   * - ``DEC_OFFSET``
     - soft table scale (units per nat)
     - pages decoded at CIRC 256
   * - 0x1 (reset value)
     - 2.16
     - 272
   * - 0x10
     - 2.16
     - 289
   * - 0x30
     - 2.16
     - 290
   * - 0x10
     - 2.6
     - 291
   * - 0x30
     - 2.6
     - 293

``python3 -m erf_model oracle --circ 256`` prints this table. With plain offset min-sum, offsets 0 and 2 lose pages, a
7-bit check message or a 9-bit APP gains none, and two per-iteration offset schedules tried in a floating-point model
gained at most two of the 28 misses. The floating-point decoder corrects all 28 from the same rounded tables. A floating-point layered min-sum scaled by 0.7 still misses six of the seven pages left at 0x30, even
with 60 iterations, so they mark the limit of min-sum on this set rather than of the integer widths.

The soft tables of firmware are the erfc LLRs of the typical die (4,500 cycles, retention 30, coupling 8) at 2.6 table
units per nat, which uses more of the 5-bit range than the calibration scale of 1.5 units per bit (2.16 per nat).
Calibrated tables keep the calibration scale. Table 5 holds the neighbor-conditioned table of the same die. Its classes 0
to 7 take the neighbor states 4 to 7 and classes 8 to 15 the states 0 to 3.

The adaptive program reads the page at the retry-state offsets, extends it to 3, 5 and 7 reads with delta 8 and
calibrates twice. After that it sweeps the page's thresholds with step 6, reads the neighbor wordline and reads the page
afresh with 7 reads in neighbor mode with table 5, and calibrates twice more in that mode. The neighbor read costs one read
and only pages that reach the sweep pay it. The figures of the flow model are:

.. list-table::
   :header-rows: 1

   * - program and arithmetic
     - CIRC 64
     - CIRC 256
   * - without the neighbor read, ``DEC_OFFSET`` 0x1, soft tables at 2.16 per nat
     - 290 (96.7 %), median 3 reads
     - 283 (94.3 %), median 3 reads
   * - without the neighbor read, ``DEC_OFFSET`` 0x30
     - 292 (97.3 %), median 3 reads
     - 292 (97.3 %), median 3 reads
   * - the adaptive program, ``DEC_OFFSET`` 0x30
     - 292 (97.3 %), median 3 reads
     - 296 (98.7 %), median 3 reads

``python3 -m erf_model figures --circ 256`` prints the last row, ``--plain`` the second and ``--plain --arithmetic
0x1`` the first. ``make targets`` runs the same cases through the engine at CIRC 256, and ``make targets TARGET_CIRC=64``
at CIRC 64.

The adaptive program misses tags 69, 90, 120 and 164 at CIRC 256, and tags 15, 44, 52, 66, 81, 111, 119 and 142 at
CIRC 64. Each runs out of program. Tags 120 and 164 at CIRC 256, and 44, 111, 119 and 142 at CIRC 64, are not decoded
from the bound's own input either (the oracle runs above), so the decoder arithmetic limits them.

The design does not re-center a soft read from its own bin counts, and the soft assembler keeps no such counts. The
asymmetry of the counts of a 7-read soft read, ``(N[1] + N[2] + N[3] - N[4] - N[5] - N[6]) / (N[1] + ... + N[6])``,
follows the distance of the page's thresholds from their best offsets closely (correlation 0.9 to 0.99 over the set, on
every threshold but the lowest of the lower page). But a 7-read soft decode with table 3 at each missed page's best
offsets recovers only tag 90 at CIRC 256 and tags 15, 52 and 111 at CIRC 64, so even an exact re-centering would gain at
most one and three pages, and the median of 3 reads does not depend on it.
``python3 -m erf_model centering --circ 256 --tags 69 90 120 164`` prints both.
