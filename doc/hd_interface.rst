Hard decoder interface specification
====================================

The hard decoder sits in the main read path of the SSD controller. Every codeword read from NAND passes through it once,
at line rate. It corrects what it can by bit flipping on the hard bits and passes the information bits on with a status
record. A codeword that it cannot correct is reported as uncorrectable, and firmware queues that page on Suhl-ERF as a
recovery job. The decoder uses Suhl-ERF's code, loaded at run time as a column table, so the RTL holds no code
constants. This document is what is seen at the ports and registers, written so that the block can be verified from it
alone. The top module is ``erf_hd_top``.

Parameters and sizes
--------------------

The block has one parameter, ``CIRC``, the circulant size Z. It is 64, 128 or 256, and 256 by default.

A codeword has 144 block columns of Z cells, so N = 144 Z cells. Cell ``i`` sits in block column ``i / Z`` at row
``i mod Z``. The first K = 128 Z cells are information bits, and their last 32 bits hold a CRC-32C computed exactly as in
Suhl-ERF (Castagnoli polynomial, reflected, initial value and final XOR 0xFFFFFFFF, over the information bytes before
the field, stored little-endian). The remaining 16 Z cells are parity. The code has 16 layers of Z checks, so the
syndrome has 16 Z bits.

.. list-table::
   :header-rows: 1

   * - figure
     - Z = 64
     - Z = 128
     - Z = 256
   * - input beats of 256 bits per codeword, N / 256
     - 36
     - 72
     - 144
   * - output beats of 256 bits per codeword, K / 256
     - 32
     - 64
     - 128
   * - block columns per beat
     - 4
     - 2
     - 1
   * - core groups of 1,024 cells per iteration (G)
     - 9
     - 18
     - 36
   * - block columns per core group
     - 16
     - 8
     - 4
   * - syndrome bits
     - 1,024
     - 2,048
     - 4,096

Bit order is little-endian. Beat ``k`` of an input packet carries cells ``256k`` to ``256k + 255`` with cell ``256k`` in
bit 0. Beat ``k`` of an output packet carries information cells ``256k`` to ``256k + 255`` in the same way. Core group
``g`` holds cells ``1024g`` to ``1024g + 1023``, that is block columns ``g * 1024 / Z`` onwards.

The code
--------

The code is that of Suhl-ERF: 144 block columns and 16 layers, column weight 4, 576 circulants. Block column ``c`` has
four entries, each a layer ``l`` and a shift ``s``. Row ``r`` of layer ``l`` checks cell ``c Z + (r + s) mod Z`` of every
block column ``c`` with an entry in layer ``l``. The syndrome bit of row ``r`` of layer ``l`` is the XOR of those cells,
and it is *unsatisfied* when it is 1.

Firmware loads the code as the column table, 576 entries with entry ``4c + k`` holding entry ``k`` of block column ``c``.
The order of the four entries of a column does not matter. A table in which a column has two entries in one layer is
not a code of this kind, and the decoder's behavior with it is not specified.

Ports
-----

.. list-table::
   :header-rows: 1

   * - port
     - width
     - direction
     - meaning
   * - ``clk``
     - 1
     - in
     - the only clock, 450 MHz
   * - ``rst``
     - 1
     - in
     - synchronous reset, active high
   * - ``s_apb_psel``, ``s_apb_penable``, ``s_apb_pwrite``
     - 1 each
     - in
     - APB4 control
   * - ``s_apb_paddr``
     - 13
     - in
     - byte address, bits 1:0 ignored
   * - ``s_apb_pwdata``
     - 32
     - in
     - write data
   * - ``s_apb_pstrb``
     - 4
     - in
     - must be all ones on writes, otherwise PSLVERR
   * - ``s_apb_pprot``
     - 3
     - in
     - ignored
   * - ``s_apb_prdata``
     - 32
     - out
     - read data, zero when ``PSLVERR`` is set
   * - ``s_apb_pready``, ``s_apb_pslverr``
     - 1 each
     - out
     - APB4 completion and error
   * - ``s_cw_tdata``
     - 256
     - in
     - codeword input, one codeword per packet
   * - ``s_cw_tvalid``, ``s_cw_tready``, ``s_cw_tlast``
     - 1 each
     - in, out, in
     - AXI4-Stream handshake, ``TLAST`` on the last beat
   * - ``s_cw_tuser``
     - 17
     - in
     - bit 0 is the first-beat flag on every beat, bits 16:1 the frame tag on the first beat
   * - ``m_cw_tdata``
     - 256
     - out
     - information bits, K / 256 beats per packet
   * - ``m_cw_tvalid``, ``m_cw_tready``, ``m_cw_tlast``
     - 1 each
     - out, in, out
     - AXI4-Stream handshake, ``TLAST`` on the last beat
   * - ``m_cw_tuser``
     - 129
     - out
     - bit 0 is the first-beat flag on every beat, bits 128:1 the status record on the last beat and zero on the others
   * - ``irq``
     - 1
     - out
     - level, high while ``ERR_CAUSE & ~ERR_MASK`` is not zero

Codeword input
--------------

A packet is good when it has exactly N / 256 beats, the first-beat flag on its first beat only, and ``TLAST`` on its
last beat only. The tag is taken from the first beat.

.. list-table::
   :header-rows: 1

   * - packet
     - handling
   * - good
     - decoded
   * - ``TLAST`` before beat N / 256
     - short: length error, the missing beats read as zero
   * - no ``TLAST`` on beat N / 256
     - long: length error, the beats past N / 256 are dropped up to ``TLAST``
   * - a beat with the first-beat flag before ``TLAST``
     - the open packet ends as a length error, short or long by its beat count so far, and the flagged beat starts a new
       packet
   * - a beat without the first-beat flag outside a packet
     - dropped and counted in ``STAT_DROPPED``

A packet that ends with exactly N / 256 beats but without ``TLAST`` (ended by a flagged beat) is a length error too.
A length error sets ``ERR_CAUSE.LENGTH``.

``s_cw_tready`` is low only while the block is in reset, while it is disabled and no packet is open, while the decoder
has no buffer free for the packet's beats, and while the buffer in the fill role holds a closed packet that waits for
the wait role. The decoder's four frame buffers take the roles fill, wait, decode and drain in ring order, so an empty
buffer does not by itself let a packet in. For example, with one frame decoding, one waiting and a closed packet in the
fill role, ``s_cw_tready`` stays low for the rest of the decode although the fourth buffer is empty. ``s_cw_tready``
never depends on ``s_cw_tvalid``. A good packet that follows another packet needs no idle cycle between them. Beats that
are dropped are still accepted with ``s_cw_tready`` high.

Clearing ``CTRL.ENABLE`` stops the input at the next packet boundary. A packet that is open when the block is disabled
is taken to its end, and frames already inside still finish and leave by the output.

Settings ``ITER_CAP``, ``ERASED_LIMIT`` and ``ZERO_LIMIT`` are sampled when the first beat of a packet is accepted, so a
change applies from the next packet.

Classes and outcomes
--------------------

A packet's frame is classified in this order, the first match deciding.

.. list-table::
   :header-rows: 1

   * - case
     - outcome
     - enters the core
   * - length error
     - length error (6)
     - no
   * - fewer zero cells than ``ERASED_LIMIT``
     - erased (4)
     - no
   * - fewer one cells than ``ZERO_LIMIT``
     - all-zero (5)
     - no
   * - zero syndrome on arrival
     - clean (0) when the CRC matches, CRC mismatch (3) when it does not
     - no
   * - otherwise
     - after decoding: corrected (1) when the final syndrome is zero and the CRC matches, CRC mismatch (3) when the final
       syndrome is zero and the CRC does not match, uncorrectable (2) when the final syndrome is not zero
     - yes

Success means zero syndrome and a matching CRC, so only clean and corrected frames are good. A frame that does not
enter the core leaves with its received bits. An uncorrectable frame leaves with its last decisions.

Bit flipping
------------

The decoder keeps the received word ``y``, the decisions ``x`` (``y`` at the start) and the syndrome of ``x``. It runs
iterations of G groups each, group ``g`` of iteration ``i`` being step ``t = i G + g`` of the frame. Step ``t`` does the
following for every cell ``j`` of its group.

* The energy of cell ``j`` is the number of its four checks that are unsatisfied in the syndrome that step ``t`` sees,
  plus 1 when ``x[j]`` differs from ``y[j]``.
* The cell flips when its energy is at least the threshold ``T(i)``, entry ``i`` of the threshold schedule.
* The flips of the group are committed together. Each flip inverts ``x[j]`` and the four syndrome bits of its checks.

Step ``t`` sees the syndrome after the commits of steps up to ``t - D`` and none of the later ones. D, the stale window,
is a constant of the design (``BUILD.STALE``) and is 6 at every Z. The decisions that step ``t`` reads are always up to
date, because the same group was last committed G steps earlier and D is less than G.

The frame stops at the first of these events.

.. list-table::
   :header-rows: 1

   * - stop rule
     - code
     - event
     - iterations reported
   * - zero syndrome
     - 1
     - the commit of step ``t`` leaves the syndrome zero. The commits of every later step are not applied.
     - ``i + 1`` for the iteration ``i`` of step ``t``
   * - no progress
     - 2
     - at the end of iteration ``i``, steps ``i G - D`` to ``i G + G - 1`` flipped no cell, and ``T(i)`` is at most
       every entry ``T(i + 1)`` to ``T(ITER_CAP - 1)``, and ``i + 1`` is less than ``ITER_CAP``
     - ``i + 1``
   * - iteration cap
     - 3
     - iteration ``ITER_CAP - 1`` has ended without either of the above
     - ``ITER_CAP``

Steps with a negative index do not exist and count as flipping nothing. After a no-progress stop the decisions are those
after step ``i G + G - 1``, because no later step could change them. The outcome is taken from the final syndrome
whatever rule stopped the frame. When several rules meet at one step, the zero-syndrome rule wins, so a frame whose
last step before the cap makes the syndrome zero reports stop rule 1 and is corrected. Frames that do not enter the core
report stop rule 0 and zero iterations.

The threshold schedule has 32 entries of 3 bits. Its reset value, the default schedule, is given with ``SCHEDULE`` below.

Codeword output
---------------

Every input packet gives exactly one output packet of K / 256 beats, in input order, whatever its outcome. The output
beats carry the frame's final information bits, with the missing beats of a short packet as zero. ``m_cw_tlast`` is set
on the last beat, and ``m_cw_tuser`` carries the first-beat flag on the first beat and the status record on the last.
Once ``m_cw_tvalid`` is high, the beat and its sideband stay unchanged until ``m_cw_tready`` takes it. The output puts no
idle cycle between the beats of a packet, or between packets, while it has data and ``m_cw_tready`` is high.

Status record
-------------

The record is ``m_cw_tuser[128:1]``. Bits not listed are zero.

.. list-table::
   :header-rows: 1

   * - bits
     - field
     - meaning
   * - 15:0
     - ``TAG``
     - tag of the input packet
   * - 18:16
     - ``OUTCOME``
     - 0 clean, 1 corrected, 2 uncorrectable, 3 CRC mismatch, 4 erased, 5 all-zero, 6 length error
   * - 20:19
     - ``STOP``
     - 0 not decoded, 1 zero syndrome, 2 no progress, 3 iteration cap
   * - 25:21
     - ``ITERATIONS``
     - iterations run, as in the stop-rule table
   * - 44:32
     - ``WEIGHT_IN``
     - number of unsatisfied checks of the received word, missing beats as zero and dropped beats left out
   * - 60:48
     - ``WEIGHT_OUT``
     - number of unsatisfied checks of the final decisions (``WEIGHT_IN`` for a frame that did not enter the core)
   * - 79:64
     - ``FLIPS_UP``
     - cells over all N whose final decision is 1 and received bit 0
   * - 95:80
     - ``FLIPS_DOWN``
     - cells over all N whose final decision is 0 and received bit 1
   * - 111:96
     - ``BEATS``
     - beats of the input packet, dropped beats of a long packet included, saturating at 0xFFFF

Registers
---------

The registers are 32 bits wide on word addresses. A read or write of an address that no register or table occupies
answers PSLVERR, and so does a write with ``PSTRB`` not all ones and a write to a read-only register. Every refused
access sets ``ERR_CAUSE.BAD_ACCESS`` unless a row below names another cause, and changes nothing else. An access may take
wait states.

.. list-table::
   :header-rows: 1

   * - address
     - name
     - access
     - reset
     - fields
   * - 0x000
     - ``ID``
     - RO
     - 0x48444310
     - 31:8 identifier ``HDC``, 7:4 major version, 3:0 minor version
   * - 0x004
     - ``BUILD``
     - RO
     - build
     - 8:0 ``CIRC``, 15:12 ``STALE`` (D), 21:16 groups per iteration G
   * - 0x008
     - ``CTRL``
     - RW
     - 0
     - 0 ``ENABLE``. Setting it while ``STATUS.CODE_VALID`` is 0 is refused with ``ERR_CAUSE.ENABLE_REFUSED``.
   * - 0x00C
     - ``STATUS``
     - RO
     - 0x4
     - 0 ``ENABLED``, 1 ``CODE_VALID``, 2 ``EMPTY`` (no packet open and no frame inside), 6:4 frames inside
   * - 0x010
     - ``CODE_VALID``
     - RW
     - 0
     - 0 marks the column table loaded. A write is refused with ``ERR_CAUSE.TABLE_REFUSED`` unless the block is disabled
       and empty. Every accepted write to the column table clears it.
   * - 0x014
     - ``ITER_CAP``
     - RW
     - 20
     - 4:0 iteration cap. Writing 0 is refused.
   * - 0x018
     - ``ERASED_LIMIT``
     - RW
     - 0x200
     - 15:0
   * - 0x01C
     - ``ZERO_LIMIT``
     - RW
     - 0x200
     - 15:0
   * - 0x020
     - ``ERR_CAUSE``
     - RW1C
     - 0
     - 0 ``TABLE_REFUSED``, 1 ``ENABLE_REFUSED``, 2 ``LENGTH``, 3 ``BAD_ACCESS``
   * - 0x024
     - ``ERR_MASK``
     - RW
     - 0
     - same bits as ``ERR_CAUSE``, a set bit keeps its cause off ``irq``
   * - 0x028
     - ``STAT_CLEAR``
     - WO, reads 0
     - 0
     - any write clears every statistics counter
   * - 0x040 + 4 o
     - ``STAT_OUTCOME[o]``
     - RO
     - 0
     - frames that left with outcome ``o``, for ``o`` from 0 to 6
   * - 0x060
     - ``STAT_ITERATIONS``
     - RO
     - 0
     - sum of ``ITERATIONS`` over the frames that left
   * - 0x064
     - ``STAT_IN_STALL``
     - RO
     - 0
     - cycles with ``s_cw_tvalid`` high and ``s_cw_tready`` low, reset cycles left out
   * - 0x068
     - ``STAT_OUT_HOLD``
     - RO
     - 0
     - cycles with ``m_cw_tvalid`` high and ``m_cw_tready`` low
   * - 0x06C
     - ``STAT_DROPPED``
     - RO
     - 0
     - beats dropped outside a packet or past N / 256 in a long packet
   * - 0x100 + 4 i
     - ``SCHEDULE[i]``
     - RW
     - default schedule
     - 2:0 threshold ``T(i)`` of iteration ``i``, for ``i`` from 0 to 31
   * - 0x1000 + 4 e
     - ``COLUMN[e]``
     - RW
     - survives reset
     - column-table entry ``e`` from 0 to 575: 7:0 shift, taken modulo Z and read back so, 11:8 layer

A frame *leaves* when the last beat of its output packet is accepted. The statistics counters saturate at 0xFFFFFFFF.

Writes to ``SCHEDULE`` and ``COLUMN`` are accepted only while ``CTRL.ENABLE`` is 0 and ``STATUS.EMPTY`` is 1. Otherwise
they are refused with ``ERR_CAUSE.TABLE_REFUSED`` and change nothing. Reads of both windows are always answered.

The default schedule is ``4, 3, 3, 3, ...``: threshold 4 for iteration 0 and 3 for the rest. Section *Choice of D and
the default schedule* gives the model study behind it.

Reset
-----

While ``rst`` is high, ``s_cw_tready``, ``m_cw_tvalid``, ``s_apb_pready`` and ``irq`` are low. The cycle after ``rst``
falls, the block accepts an APB access and, if enabled, input beats. Reset drops every frame inside the block without
output. An output packet cut by the reset is never finished, so a consumer that counts beats discards a packet whose next
beat carries the first-beat flag. After reset the input drops beats until one carries the first-beat flag, because the
producer may be in mid-packet. Those beats are accepted and counted in ``STAT_DROPPED``.

The column table keeps its contents through reset, but ``CODE_VALID`` and ``CTRL.ENABLE`` are cleared, so firmware
sets both again before frames flow. ``SCHEDULE`` and every other register return to their reset values.

Ordering
--------

Frames leave in input order. There is no other ordering question at the ports: the APB port is the only writer of the
tables, and it may write them only while no frame is inside.

Choice of D and the default schedule
------------------------------------

We chose both with the bit-exact model of the core at Z = 256 and a cap of 20 (``python3 -m erf_model hd study``,
about five minutes on two processes). Every point decodes the same 300 codewords with independent bit errors, drawn
from seeds of their own, apart from those of the block's targets. A frame fails when its final decisions differ from
the codeword sent. Each cell gives the failed frames and the mean iterations.

.. list-table:: Threshold schedules at D = 6, 300 codewords per point
   :header-rows: 1

   * - schedule
     - 1e-3
     - 2e-3
     - 3e-3
     - 4e-3
     - frames over 3 iterations at 1e-3
   * - 4 for eight iterations, then 3
     - 0 / 8.35
     - 1 / 9.74
     - 3 / 10.67
     - 7 / 12.34
     - 90.3 %
   * - 4 for two iterations, then 3
     - 0 / 2.93
     - 1 / 3.74
     - 3 / 4.67
     - 7 / 6.34
     - 11.7 %
   * - 4, then 3
     - 0 / 2.03
     - 1 / 2.77
     - 2 / 3.69
     - 6 / 5.39
     - 0.3 %
   * - 3
     - 0 / 1.99
     - 1 / 3.06
     - 3 / 5.16
     - 121 / 12.21
     - 0.3 %
   * - 5, 4, then 3
     - 0 / 3.03
     - 1 / 3.77
     - 2 / 4.69
     - 6 / 6.39
     - 12.0 %
   * - 4, 3 for nine iterations, then 2
     - 0 / 2.03
     - 1 / 2.82
     - 1 / 3.76
     - 12 / 5.83
     - 0.3 %
   * - 4
     - 271 / 2.80
     - 300 / 3.01
     - 300 / 3.02
     - 300 / 3.03
     - 0 %

Two errors on one check have energy 3, and at 1e-3 nearly every codeword of Z = 256 holds such a pair. Every iteration
held at threshold 4 therefore adds an iteration to almost every frame, and a schedule that stays at 4 fails nearly
all of them. The schedule of threshold 4 for eight iterations averaged 8.35 iterations at 1e-3, more than twice what
the line rate allows. Threshold 3 from the first iteration is slightly faster at 1e-3 but flips correct cells once
errors crowd, and it fails 40 % of the frames at 4e-3.

The default schedule is 4 for iteration 0 and 3 after it. We ran it against constant 3 once more on 1,000 codewords
per rate. Both failed 2 frames of 1,000 at 2e-3, so both meet the correction target. At 1e-3 the default took 2.06
iterations on average and constant 3 took 1.95, and at 2e-3 they took 2.79 and 3.11. We accept the 0.11 iterations,
about 4 core cycles per codeword at 1e-3, for a frame error rate ten times lower at 4e-3, where every failed frame
becomes a recovery job. A codeword arrives every 144 cycles and takes 36 cycles per iteration plus D in the core, so
the mean must stay below 3.8 iterations. With the default schedule no frame of the 300 at 1e-3 took more than four.

.. list-table:: Stale window D with the default schedule, 300 codewords per point
   :header-rows: 1

   * - D
     - 1e-3
     - 2e-3
     - 3e-3
   * - 1
     - 0 / 1.98
     - 1 / 2.60
     - 2 / 3.42
   * - 2
     - 0 / 1.99
     - 1 / 2.63
     - 2 / 3.46
   * - 4
     - 0 / 2.01
     - 1 / 2.69
     - 2 / 3.60
   * - 6
     - 0 / 2.03
     - 1 / 2.77
     - 2 / 3.69
   * - 8
     - 0 / 2.04
     - 1 / 2.84
     - 3 / 3.85

D = 6 costs 0.05 iterations at 1e-3 against D = 1 and fails no more frames up to 3e-3, so D stays at 6, the depth that
the core's pipeline needs at 450 MHz. These figures come from the model alone. The RTL's own measurements are those of
the block's targets, on other seeds.
