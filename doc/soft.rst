Soft assembler and LLR mapper
=============================

The soft assembler (``erf_soft_asm``) folds the reads of a soft step into per-cell bins and keeps them in four soft
buffers. The LLR mapper (``erf_llr_map``) turns bins into channel LLRs for the decoder, erases cells on bad bitlines, and
counts the decoder's decisions per class for the LLR calibration. Both run at one beat or one block column per cycle and
never stall. A bin is the number of reads of the cell that returned 1, so reads may fold in any order and the result is
the same.

Soft buffers
------------

Each buffer is one single-port RAM behind ``erf_ram_sp`` with a registered read. A word holds 256 cells of ``SOFT_BITS``
bits each, and cell ``j`` of the word sits in bits ``[j*SOFT_BITS +: SOFT_BITS]``. Word ``w`` holds cells ``256 w`` to
``256 w + 255`` of the codeword, so beat ``k`` of a page read lands in word ``k / 2``, the low half of the word for an even
beat and the high half for an odd one.

.. list-table::
   :header-rows: 1

   * - ``CIRC``
     - words per buffer
     - word width (3 soft bits)
     - block columns per word
   * - 256
     - 144
     - 768
     - 1
   * - 128
     - 72
     - 768
     - 2
   * - 64
     - 36
     - 768
     - 4

At ``CIRC`` 64, for example, block column 9 is word 2, cells 64 to 127 of the word.

Fold pipeline
-------------

A beat from the intake is registered first (the arrival stage). All decisions are taken there, in the cycle of the RAM
access:

* The beat is live when its generation still equals ``ctx_gen`` of its context and its fold mode is not a sweep. Sweep
  beats are never written, because the sweep sample is the intake's ones count. A beat that is not live does nothing.
* A live first half reads its word and is parked, with its 128 read bits and the load or add decision, as the pending
  beat. The decision is a load when the word's bit in the buffer's written-word map is clear, or when the fold mode is
  neighbor.
* A live second half whose buffer and word match the pending beat folds and writes the whole word. Each cell becomes the
  read bit on a load, or the old bin plus the read bit, saturating at ``2^SOFT_BITS - 1``, on an add. The word's map bit is
  set.

The write uses the RAM output of the read in the previous active cycle. The wrapper holds ``rdata`` through idle cycles, so
a gap between the two beats of a word costs nothing. The example below shows two words arriving back to back and then a
gap.

.. list-table::
   :header-rows: 1

   * - cycle
     - ``fa_*``
     - arrival stage
     - buffer port
   * - 0
     - word 0, half 0
     -
     -
   * - 1
     - word 0, half 1
     - word 0, half 0
     - read word 0
   * - 2
     - word 1, half 0
     - word 0, half 1
     - write word 0 (old bins from the read of cycle 1)
   * - 3
     - idle
     - word 1, half 0
     - read word 1
   * - 4
     - word 1, half 1
     -
     - idle, ``rdata`` holds word 1
   * - 5
     -
     - word 1, half 1
     - write word 1

Neighbor reads (fold mode 1) land in their own buffer and always load, so the cell's bin is the neighbor bit and bit 0 of
the buffer word holds it. Stripe member reads (fold mode 3) fold like soft reads, which with a cleared map is a load.

The written-word map has one flop per word and buffer. It is cleared by ``buf_setup`` with ``buf_setup_clear`` set. A
setup without clear leaves the map as it is, so an extending step keeps adding. A setup also drops a pending beat of its
buffer.

Special cases:

* A short packet that ends after a first half leaves that half pending. Its word is never written, and the pending beat
  is dropped by the next first half, by a setup of its buffer, or by a decoder read of its buffer.
* A step left in mid-packet stops at the first beat whose arrival stage sees the new generation. Words completed before
  that beat keep their new bins.
* A fold access to a buffer in ``dec_buf_active``, or to a buffer that the decoder reads in the same cycle, is not made
  and the word is lost. The flow sequencer never grants such a buffer, and an assertion reports it.
* A beat whose word is past the end of the buffer is dropped.

Quiet buffers and cell counts
-----------------------------

``buf_quiet[b]`` is low while a beat of buffer ``b`` is on the ``fa_*`` inputs or in the arrival stage, which is the
last stage that touches the buffer. A buffer that is quiet in one cycle therefore has no beat in the arrival stage in
the next, and the flow sequencer's allocator relies on this when it checks kept buffers a cycle before their grant. A
pending first half does not count, because a short packet may leave one behind for good.

The assembler keeps no count of cells per bin. A soft buffer's cells are counted per bin when it is decoded, by the
mapper's decision tally (see below), which leaves defect cells out and splits each bin by the neighbor bit. The LLR
calibration reads that tally. A count taken in the assembler could do neither, because the assembler never sees the
defect bitmap and folds a buffer without its neighbor buffer.

Decoder read port
-----------------

``sb_rd_valid`` reads the word of column ``sb_rd_col`` from ``sb_rd_buf`` and from ``sb_rd_nbuf`` in the same cycle. One
cycle later the column's ``CIRC`` cells are selected from each word, and the bins and bit 0 of the neighbor buffer's cells
are registered, so ``sb_rd_bins`` and ``sb_rd_nbits`` are valid two cycles after the request and hold until the next one.
The decoder owns a buffer's port whenever it reads it.

Neighbor bits come from bit 0 only for a buffer whose last setup had ``buf_setup_neighbor`` set. A buffer set up
without it reads as all zeros on ``sb_rd_nbits``, and one set up with ``buf_setup_ones`` as well reads as all ones
without any read (the neighbor of wordline 4095). The flow sequencer names a plain decode's own buffer as its neighbor
buffer, so plain decodes see ``n = 0``.

LLR mapper
----------

Tables
~~~~~~

The six static tables (hard, soft 3, 5 and 7, RAID and neighbor-conditioned) hold 16 classes of 5-bit signed LLRs in flops
without reset, like RAM contents. Each buffer has one more table, used by table select 7, which the calibration unit writes
one class per cycle through ``cal_wr_*``. Select 6 maps every cell to 0.

A cell's class is its bin. With table 5 it is ``8 * neighbor + bin``, so with two soft bits classes 4 to 7 and 12 to 15
stay unused.

Configuration windows
~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - byte address
     - contents
     - answer
   * - 0x0A00 + 4 i, i < 24
     - table ``i / 4``, classes ``4 (i mod 4)`` to ``4 (i mod 4) + 3``, one per byte in bits 4:0
     - next cycle, reads sign-extended to 8 bits per byte
   * - 0x0A60 to 0x0AFF
     - nothing
     - next cycle, ``cfg_error``
   * - 0x8000 + 0x2000 s + 4 w, w < 144 Z / 32
     - defect slot ``s``, cells ``32 w`` to ``32 w + 31``
     - after the bitmap port is free (read 3 cycles, write 4 cycles when free)
   * - any other address
     - nothing
     - next cycle, ``cfg_error``

Each defect slot is a RAM of 144 words of ``CIRC`` bits, one word per block column, so the mapper reads a column's defect
bits in one access. A 32-bit configuration write is a read-modify-write of the column's word. Map and tally reads always
take the port, and a configuration access waits for a cycle in which neither uses its slot. A write during a decode that
uses the slot can reach that decode or not, word by word.

Mapping
~~~~~~~

.. list-table::
   :header-rows: 1

   * - cycle
     - work
   * - 0
     - ``map_*`` sampled, defect word read, classes formed, table chosen by ``map_sel`` and ``map_buf``
   * - 1
     - 16-entry lookup per lane, and LLR 0 where the defect bit is set (``map_defect`` 1 is slot 0, 2 is slot 1, 0 none)
   * - 2
     - ``map_llr`` valid, held until the next result

Decision tally
~~~~~~~~~~~~~~

A tally request carries one column of the final pass: bins, neighbor bits, decisions and the defect slot field. The class
is always ``8 * tally_nbits + bin``, so the decoder drives ``tally_nbits`` with zeros for a decode that is not
neighbor-conditioned. Cells whose defect bit is set are left out. For each of the 16 classes the mapper counts the cells
and the cells decided 1, in four stages: the defect read and class decode, popcounts over groups of 32 lanes, the sum of the
``CIRC / 32`` groups, and the add into the 16-bit counters of ``tally_buf``, which saturate at 65,535. ``tally_start`` with
a column makes that column the first of a new tally. The counts of a column are in ``tally_cells`` and ``tally_ones``
four cycles after its request.

Ports added to the unit interfaces
----------------------------------

.. list-table::
   :header-rows: 1

   * - signal
     - direction
     - width
     - meaning
   * - ``tally_cells``
     - llr -> cal
     - 4 x 16 x 16
     - cells counted for buffer ``b``, class ``k`` in bits ``[(16 b + k) * 16 +: 16]``
   * - ``tally_ones``
     - llr -> cal
     - 4 x 16 x 16
     - cells decided 1, same layout
   * - ``cal_wr_valid``
     - cal -> llr
     - 1
     - write one entry of a calibrated table
   * - ``cal_wr_buf``, ``cal_wr_class``, ``cal_wr_llr``
     - cal -> llr
     - 2, 4, 5
     - buffer, class and LLR of the entry

Rules for the neighbors
-----------------------

The bound checkers ``erf_soft_asm_checker`` and ``erf_soft_map_checker`` assert these rules, together with the port use,
read-then-write pairing, written-word map semantics and the one-cycle lead of ``buf_quiet`` inside the units:

* The flow sequencer sets up a buffer only while its ``buf_quiet`` bit is high and it is not in ``dec_buf_active``.
* The intake sends the two halves of a word in order within one packet and no word past ``144 CIRC / 256 - 1``.
* The decoder never reads a buffer that folds, and never names one defect slot in ``map_*`` and ``tally_*`` in one cycle.
  ``map_sel`` 6 and a defect field of 3 are not used.
* The register block sends one configuration request at a time.

Checks run
----------

Both units are clean under Verilator ``-Wall`` and slang at ``CIRC`` 64, 128 and 256, and the synthesis lint finds no latch,
loop or multiply driven net, also with the ASAP7 macros. A smoke testbench for each unit, with a behavioral model of its
own, passes in the simulator and in Verilator, also with the ASAP7 macro models and from a random start state. The one for
the assembler covers fold orders, neighbor and extending steps, short, stale and abandoned packets, saturation, decoder
reads beside folding and a reset in mid-packet. The one for the mapper covers the tables and their holes, the defect
bitmaps, mapping, the tally and its saturation. These testbenches are not part of the repository, and the top-level tests
written from the specification are separate. Synthesis of each unit alone for the ASAP7 slow corner meets the 2.22 ns clock on its layout
estimate at ``CIRC`` 64 and 256. Both units also close layout at ``CIRC`` 64 at the slow and the fast corner
(``make pnr-erf_soft_asm`` and ``make pnr-erf_llr_map``), as the layout document shows.
