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
column ``e / 4``. It has one write port and three read ports. Every read port is registered: an index presented in cycle
``t`` gives its entries in cycle ``t + 1``. The entries of a multi-entry port are packed with the lowest entry index in
the lowest bits.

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

``erf_hd_regs`` decodes APB and keeps the settings, the schedule, the error causes and the statistics counters.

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
builds the arrival syndrome. When a packet ends and its last beat has been folded into the syndrome, the input offers
the frame to the wait role.

.. list-table::
   :header-rows: 1

   * - signal
     - width
     - direction
     - meaning
   * - ``fill_free``
     - 1
     - in
     - the fill buffer holds no frame, so a new packet may start
   * - ``fill_wr_en``, ``fill_wr_word``, ``fill_wr_bank``, ``fill_wr_data``
     - 1, log2 ``GROUPS``, 2, 256
     - out
     - one beat into both arrays of the fill buffer
   * - ``hand_valid``, ``hand_ready``
     - 1, 1
     - out, in
     - the finished frame, held until ``hand_ready``, which is high while the wait role is free
   * - ``hand_record``, ``hand_syndrome``
     - 40, ``SYND_W``
     - out
     - tag, beats, length error, erased, all-zero and the sampled cap; the arrival syndrome

Frame buffers
-------------

``erf_hd_frames`` holds the four frame buffers, each a received array and a decision array of four banks of
``GROUPS`` x 256 bits behind ``erf_ram_1r1w``, and the ring of roles: fill, wait, decode, drain. A buffer takes the
roles in this order and moves on only when the next role is free, so frames leave in input order. The unit keeps the
waiting frame's syndrome, counts its weight and checks it for zero, and sends a frame that does not need decoding from
the decode role to the drain without starting the core. Read ports of the core and the output have a latency of two
cycles: an address in cycle ``t`` gives data in cycle ``t + 2``.

.. list-table::
   :header-rows: 1

   * - signal
     - width
     - direction
     - meaning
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
     - the frame moves to the drain role and the output takes its record
   * - ``out_rd_en``, ``out_rd_word`` / ``out_rd_dec``, ``out_rd_rec``
     - 4, 4 x log2 ``GROUPS`` / 1,024, 1,024
     - in / out
     - per-bank reads of both arrays of the drain buffer, bank ``k`` in bits ``256k`` onwards
   * - ``drain_release``
     - 1
     - in
     - the output has read everything it needs, so the drain buffer is free
   * - ``frames_inside``
     - 3
     - out
     - frames held in the four buffers

Bit-flip core
-------------

``erf_hd_core`` runs one group per cycle on the decode buffer as the specification's bit-flipping rules state, with the
stale window ``ERF_HD_STALE``. It reads the column table through ``core_group``, the schedule and its own copy of the
syndrome, and takes the frame's cap at start. It raises ``core_done`` once the frame's last commit has been applied and
the final syndrome's weight is counted.

Output
------

``erf_hd_out`` takes the drain record, reads one information beat per cycle and the parity beats through the banks that
the information reads leave idle, counts the changed cells, runs the CRC-32C at 256 bits per cycle and sends the output
packet with the status record on its last beat. Beats at or past ``BEATS`` of a short packet read as zero. It raises
``ev_leave`` when the last beat is accepted.
