Hard decoder units
==================

The hard decoder is six units under ``erf_hd_top``, which only wires them. Codewords enter through ``erf_hd_in``, wait
and decode in the four frame buffers of ``erf_hd_frames``, are corrected by ``erf_hd_core`` and leave through
``erf_hd_out``. ``erf_hd_regs`` holds the registers and ``erf_hd_coltab`` the column table. Field positions of the
records below are in ``rtl/hd/erf_hd_defs.vh``.

Sizes that every unit derives from ``CIRC`` (Z):

.. list-table::
   :header-rows: 1

   * - name
     - value
     - meaning
   * - ``SHIFT_W``
     - log2 Z
     - width of a shift
   * - ``ENTRY_W``
     - 4 + ``SHIFT_W``
     - a column-table entry, ``{layer, shift}``
   * - ``IN_BEATS``
     - 9 Z / 16
     - input beats per codeword
   * - ``OUT_BEATS``
     - Z / 2
     - output beats per codeword
   * - ``GROUPS``
     - 9 Z / 64
     - core groups per iteration, and 1,024-bit words per frame buffer
   * - ``SYND_W``
     - 16 Z
     - syndrome bits, layer ``l`` in bits ``l Z`` to ``l Z + Z - 1``
   * - ``BEAT_ENTRIES``
     - 1,024 / Z
     - column-table entries of one input beat
   * - ``GROUP_ENTRIES``
     - 4,096 / Z
     - column-table entries of one core group

Input beat ``b`` lands in word ``b / 4``, bank ``b mod 4`` of the fill buffer. Word ``w`` of a frame buffer holds core
group ``w``, bank ``k`` holding its cells ``256k`` to ``256k + 255``.

Column table
------------

``erf_hd_coltab`` holds the 576 entries in flops, entry ``e`` being ``{layer, shift}`` of entry ``e mod 4`` of block
column ``e / 4``. The entries are kept as one row per core group, so the core reads a whole row and the input a quarter
of one. It has one write port and three read ports. Every read port is registered: an index presented in cycle ``t``
gives its entries in cycle ``t + 1``. An index past the table reads zero. The entries of a multi-entry port are packed
with the lowest entry index in the lowest bits. The entries have no reset, since the table survives a reset of the
block. Only the register block writes, and only while the block is disabled and empty, so a read never meets a write.

.. list-table::
   :header-rows: 1

   * - signal
     - width
     - from
     - meaning
   * - ``wr_en``, ``wr_index``, ``wr_entry``
     - 1, 10, 12
     - regs
     - APB write of entry ``wr_index``, data bits 11:8 layer and 7:0 shift, the shift taken modulo Z
   * - ``rd_index`` / ``rd_entry``
     - 10 / 12
     - regs
     - APB read, the shift zero-extended
   * - ``core_group`` / ``core_entries``
     - log2 ``GROUPS`` / ``GROUP_ENTRIES`` x ``ENTRY_W``
     - core
     - the entries of group ``core_group``
   * - ``in_beat`` / ``in_entries``
     - log2 ``IN_BEATS`` / ``BEAT_ENTRIES`` x ``ENTRY_W``
     - input
     - the entries of the block columns of beat ``in_beat``

Registers
---------

``erf_hd_regs`` decodes APB and keeps the settings, the schedule, the error causes and the statistics counters. An
access is decoded in its first access-phase cycle and answered one cycle later. A ``COLUMN`` read takes two more wait
states, because the index is registered before the table's registered read port. A refused access is answered with
``PSLVERR`` and zero read data, sets one error cause and changes nothing else. When several rules refuse one access, a
malformed access (unmapped address, partial ``PSTRB`` on a write, write to a read-only register, ``ITER_CAP`` of zero)
sets ``BAD_ACCESS``, and only a well-formed access sets ``TABLE_REFUSED`` or ``ENABLE_REFUSED``. A ``COLUMN`` write
reaches the table one cycle after the access is decoded, with ``CODE_VALID`` cleared in the same cycle.

The statistics counters register each event first and add it in the next cycle, saturating at 0xFFFFFFFF, so a
counter shows an event two cycles after it. A ``STAT_CLEAR`` write also drops the events registered in its cycle.
``irq`` is combinational from the ``ERR_CAUSE`` and ``ERR_MASK`` flops.

.. list-table::
   :header-rows: 1

   * - signal
     - width
     - direction
     - meaning
   * - ``enable``
     - 1
     - out
     - ``CTRL.ENABLE``
   * - ``iter_cap``, ``erased_limit``, ``zero_limit``
     - 5, 16, 16
     - out
     - settings, sampled by the input at a packet's first beat
   * - ``schedule``
     - 96
     - out
     - threshold of iteration ``i`` in bits ``3i + 2`` to ``3i``
   * - ``col_wr_en``, ``col_wr_index``, ``col_wr_entry``
     - 1, 10, 12
     - out
     - write port of the column table
   * - ``col_rd_index`` / ``col_rd_entry``
     - 10 / 12
     - out / in
     - APB read port of the column table
   * - ``packet_open``, ``frames_inside``
     - 1, 3
     - in
     - from the input and the frame buffers, for ``STATUS``, and for the rule that tables are written only while empty
   * - ``ev_leave``, ``ev_outcome``, ``ev_iterations``
     - 1, 3, 5
     - in
     - from the output, a frame left
   * - ``ev_dropped``, ``ev_length``
     - 1, 1
     - in
     - from the input, a beat was dropped, a packet ended in a length error
   * - ``in_valid``, ``in_ready``, ``out_valid``, ``out_ready``
     - 1 each
     - in
     - the stream handshakes, for the stall and hold counters
   * - ``irq``
     - 1
     - out
     - interrupt

Input
-----

``erf_hd_in`` frames packets, counts beats and ones, writes each accepted beat to both arrays of the fill buffer and
builds the arrival syndrome in one accumulator of ``SYND_W`` flops. A beat is framed as it is accepted: it is a first
beat when it carries the flag, a packet beat while a packet is open, and is dropped otherwise. The settings and the tag
are sampled with a first beat. The beat then waits in stage A, where ``in_beat`` presents its index to the column
table. In stage B it is written to the fill buffer, each of its block columns is rotated by the shift of each of its
four entries and XORed into that entry's layer, and its ones are added to the count. A packet's first beat folds into a
cleared accumulator.

Each packet has a record in the receive slot while it arrives. When the packet ends, its record moves to the closing
slot, and ``hand_valid`` rises the cycle after, once its last beat has left stage B. The erased and all-zero classes
are compared from the ones count in the handover cycle. A first beat leaves stage A only when the packet before it, if
not yet handed over, is alone in the closing or receive slot and ``hand_ready`` is high. Since ``hand_ready`` stays
high until a handover, that packet is handed over no later than the cycle in which the new packet first folds, and the
accumulator is never shared. Stage A also needs ``fill_free`` for a first beat.

``s_cw_tready`` is computed from registers, ``enable``, ``fill_free`` and ``hand_ready``, never from ``s_cw_tvalid``.
While a packet is open it stays high. Between packets it needs ``enable`` and ``fill_free``, and if a packet is waiting
for its handover, ``hand_ready`` too. A flagged beat that ends an open packet cannot be foreseen, so it is accepted
and may wait in stage A, with ``s_cw_tready`` low, until the open packet can be handed over. This is the only case in
which an accepted beat waits. A flagged beat that arrives while the block is disabled and a packet is open ends that
packet and starts a new one, which is then taken to its end.

Writes follow the order of the beats. Beat 0 of every packet is written first and once, and a packet's writes all come
before its handover. The next packet's first write comes no earlier than the cycle of the previous packet's
handover, as the frame buffers require. Beats past ``IN_BEATS`` and dropped beats are
not written. ``packet_open`` is high from a beat's acceptance until its frame is handed over. ``ev_dropped`` and
``ev_length`` pulse two cycles after the beat that causes them is accepted, or later if it waits in stage A. A flagged
beat with ``TLAST`` that ends an open packet makes two length errors and one ``ev_length`` pulse.

.. list-table::
   :header-rows: 1

   * - signal
     - width
     - direction
     - meaning
   * - ``enable``, ``iter_cap``, ``erased_limit``, ``zero_limit``
     - 1, 5, 16, 16
     - in
     - settings from the registers
   * - ``in_beat`` / ``in_entries``
     - log2 ``IN_BEATS`` / ``BEAT_ENTRIES`` x ``ENTRY_W``
     - out / in
     - column-table lookup of the beat in stage A
   * - ``fill_free``
     - 1
     - in
     - a new packet may start in the frame buffers
   * - ``fill_wr_en``, ``fill_wr_word``, ``fill_wr_bank``, ``fill_wr_data``
     - 1, log2 ``GROUPS``, 2, 256
     - out
     - one beat into both arrays of the fill buffer, registered
   * - ``hand_valid``, ``hand_ready``
     - 1, 1
     - out, in
     - the finished frame, held until ``hand_ready``. ``hand_ready`` must not fall before a handover.
   * - ``hand_record``, ``hand_syndrome``
     - 40, ``SYND_W``
     - out
     - tag, beats, length error, erased, all-zero and the sampled cap; the arrival syndrome from flops
   * - ``packet_open``, ``ev_dropped``, ``ev_length``
     - 1, 1, 1
     - out
     - to the registers

Frame buffers
-------------

``erf_hd_frames`` holds the four frame buffers, each a received array and a decision array of four banks of
``GROUPS`` x 256 bits behind ``erf_ram_1r1w``. A buffer takes four roles in turn: fill, wait, decode and drain. Each
role holds at most one buffer, so with four buffers a free role always finds a free buffer. A buffer moves on only when
the next role is free, which keeps frames in input order and uses the buffers in ring order 0, 1, 2, 3, 0 and so on.

The RAM wrapper keeps an array of 4,096 bits or less in flops. At ``CIRC`` 64 a bank holds 9 words (2,304 bits), and
its 32 banks in flops came to about 300,000 cells, so in the macro build (``ERF_ASAP7_MACROS``) we give such a bank 32
words. The wrapper then builds it of one row of six ``fakeregfile_32x46`` tiles, and the words past ``GROUPS`` are
never addressed. At ``CIRC`` 128 and 256 the banks are over the limit already and keep their depth of ``GROUPS``, and
a build without the macros keeps it at every size.

A write of word 0, bank 0 starts a frame in the next buffer in ring order, and every later write goes to the open
frame. The input writes beat 0 of every packet first and only once. The handover moves the fill buffer to the wait
role. ``hand_ready`` is high while the wait role is free and the fill role holds a frame, and it falls only with a
handover, so the input can count on a handover that it has seen offered.

The next packet may start in the cycle of the previous handover or later, never earlier. For example, at line rate the
last beat of packet 5 is written in cycle ``t`` and handed over in cycle ``t + 1``, and the first beat of packet 6 is
written in that same cycle ``t + 1``. ``fill_free`` tells whether a start write in the current cycle is allowed: the
fill role is free, or ``hand_ready`` is high so that its frame can be handed over in the same cycle. It is computed from
registers and falls only in the cycle after a start, when the wait role is still busy.

At the handover the unit stores the record and the syndrome of the frame in the wait role and counts the syndrome's
ones in three pipeline stages, which take ``hand_syndrome`` as it is in the handover cycle. The waiting frame leaves for
the decode role as soon as its weight is known and the decode role is free. It starts the core in that cycle
(``core_start``, with ``core_idle`` high) unless it is a length error, erased, all-zero or has a zero syndrome. Such a
frame skips the core: its drain record has ``DECODED``, ``STOP`` and ``ITERATIONS`` zero, ``ZERO`` set from the weight
and ``W_OUT`` equal to ``W_IN``. A frame in the core is ready for the drain once ``core_done`` has filled in its results.
With the core and the drain free, ``core_start`` follows the handover by three cycles.

The drain record is offered while the decode frame is ready and the drain role is free or being released in the same
cycle, so a waiting frame follows the previous one without a gap. Read ports of the core and the output have a latency
of two cycles: an address in cycle ``t`` gives data in cycle ``t + 2``. Each read keeps the buffer it was addressed to,
so data already in flight is not lost when a role moves on. The core may read and write from the cycle after
``core_start``.

.. list-table::
   :header-rows: 1

   * - signal
     - width
     - direction
     - meaning
   * - ``fill_free``
     - 1
     - out
     - a start write in this cycle finds a free buffer, provided the open frame, if any, is handed over in the same
       cycle
   * - ``fill_wr_en``, ``fill_wr_word``, ``fill_wr_bank``, ``fill_wr_data``
     - 1, log2 ``GROUPS``, 2, 256
     - in
     - one beat into both arrays, word 0 and bank 0 starting a frame
   * - ``hand_valid``, ``hand_ready``
     - 1, 1
     - in, out
     - handover of the fill frame to the wait role. ``hand_ready`` is high while the wait role is free and the fill role
       holds a frame, does not depend on ``hand_valid`` and falls only with a handover.
   * - ``hand_record``, ``hand_syndrome``
     - 40, ``SYND_W``
     - in
     - read in the handover cycle only. ``hand_syndrome`` feeds the weight count directly and must come from flops.
   * - ``core_idle``
     - 1
     - in
     - the core can take a frame
   * - ``core_start``, ``core_syndrome``, ``core_cap``
     - 1, ``SYND_W``, 5
     - out
     - one-cycle start of the decode frame with its arrival syndrome and cap
   * - ``core_rd_en``, ``core_rd_word`` / ``core_rd_dec``, ``core_rd_rec``
     - 1, log2 ``GROUPS`` / 1,024, 1,024
     - in / out
     - read of one word of both arrays of the decode buffer
   * - ``core_wr_en``, ``core_wr_word``, ``core_wr_dec``
     - 1, log2 ``GROUPS``, 1,024
     - in
     - write of one decision word of the decode buffer
   * - ``core_done``, ``core_iterations``, ``core_stop``, ``core_zero``, ``core_weight``
     - 1, 5, 2, 1, 13
     - in
     - one-cycle end of the frame, after its last commit, with its results and final syndrome weight
   * - ``drain_valid``, ``drain_ready``, ``drain_record``
     - 1, 1, 70
     - out, in, out
     - the frame moves to the drain role and the output takes its record. ``drain_valid`` may depend on
       ``drain_release`` in the same cycle.
   * - ``out_rd_en``, ``out_rd_word`` / ``out_rd_dec``, ``out_rd_rec``
     - 4, 4 x log2 ``GROUPS`` / 1,024, 1,024
     - in / out
     - per-bank reads of both arrays of the drain buffer, bank ``k`` in bits ``256k`` onwards
   * - ``drain_release``
     - 1
     - in
     - the output has issued its last read, so the drain buffer is free from the next cycle
   * - ``out_leave``
     - 1
     - in
     - a frame left the output (``ev_leave``)
   * - ``frames_inside``
     - 3
     - out
     - frames in the block, counted from their start write to their leaving, at most five

Bit-flip core
-------------

``erf_hd_core`` runs one group per cycle on the decode buffer as the specification's bit-flipping rules state, with the
stale window ``ERF_HD_STALE``. It reads the column table through ``core_group``, the schedule and its own copy of the
syndrome, and takes the frame's cap at start. It raises ``core_done`` once the frame's last commit has been applied and
the final syndrome's weight is counted.

Output
------

``erf_hd_out`` takes the drain record and reads one information beat per cycle. Info beat ``c`` is read from bank
``c mod 4``, word ``c / 4`` of both arrays. Parity beat ``p`` (word ``OUT_BEATS / 4 + p / 4``, bank ``p mod 4``) is read
together with info beat ``p + 1``, whose bank differs, so all parity has been read after ``Z / 16 + 1`` cycles. The
drain buffer is released as the last info read is issued, and the next drain record is taken in the same cycle.
Beats at or past ``BEATS`` of the packet read as zero in both arrays.

Two cycles after a read the unit picks the info and parity banks, feeds the info beat to the CRC-32C
(``erf_crc32c`` at 256 bits) and counts the cells whose decision is 1 over a received 0 (``FLIPS_UP``) and the reverse
(``FLIPS_DOWN``) in both lanes. The CRC and the counts are final three cycles later. The beat waits in a delay line of
the same length, so the status record is complete when the last beat enters the output FIFO, and the last beat never
waits for it. The FIFO has eight entries, and reads are issued on credit, so with the consumer always ready one beat
leaves per cycle with no gap inside a packet or between packets. A beat reaches ``m_cw_tdata`` six cycles after its
read.

The outcome follows the specification's order: length error, erased, all-zero, then a nonzero final syndrome is
uncorrectable, and a zero one is a CRC mismatch, corrected or clean by the CRC and ``DECODED``. ``ev_leave``,
``ev_outcome`` and ``ev_iterations`` pulse the cycle after the last beat is accepted.

.. list-table::
   :header-rows: 1

   * - signal
     - width
     - direction
     - meaning
   * - ``drain_valid``, ``drain_ready``, ``drain_record``
     - 1, 1, 70
     - in, out, in
     - the next frame to drain. ``drain_ready`` is high while no frame is being read and in the cycle of the last read.
   * - ``out_rd_en``, ``out_rd_word`` / ``out_rd_dec``, ``out_rd_rec``
     - 4, 4 x log2 ``GROUPS`` / 1,024, 1,024
     - out / in
     - per-bank reads of the drain buffer, at most two banks a cycle
   * - ``drain_release``
     - 1
     - out
     - high in the cycle of the frame's last read
   * - ``m_cw_*``
     -
     - out, ``m_cw_tready`` in
     - the codeword output stream of the specification
   * - ``ev_leave``, ``ev_outcome``, ``ev_iterations``
     - 1, 3, 5
     - out
     - a frame left, registered one cycle after its last beat was accepted

With the core and the output free, a frame's first output beat comes eight cycles after ``core_done``, and eleven cycles
after the handover for a frame that skips the core. The unit testbench measures both.
