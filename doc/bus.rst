Register and bus port
=====================

The register and bus port is where firmware and buffer DRAM meet the engine. It has five modules in ``rtl/bus``:
``erf_regs`` answers the APB bus and feeds the table windows of the other units, ``erf_cpl`` queues completion records
and sends them out as a stream, ``erf_obuf`` holds decoded pages and checks their CRC-32C, ``erf_axi_wr`` writes good
pages to DRAM, and ``erf_stats`` keeps the statistics counters. A sixth module, ``erf_crc32c``, is the CRC pipeline
inside the output buffer. The port formats,
register map and table windows are specified in the interface specification. This page explains how the modules work
inside.

Every valid and ready output of these modules is gated by ``rst`` directly, not only through its register, so nothing is
offered or accepted from the first cycle ``rst`` is high. This puts ``rst`` on a short combinational path to those
outputs.

Register block
--------------

An APB access is decoded in its first access-phase cycle (``PSEL`` and ``PENABLE`` high, block idle). For a register,
the read data and ``PSLVERR`` are registered at the end of that cycle and ``PREADY`` is high in the next one, so every
access takes exactly one wait state. Register writes and the command pulses also take effect at the end of the decode
cycle. The ``ABORT`` and ``QUAR_CLEAR`` pulses are therefore high in the cycle the APB write completes, which is the
abort cycle of the specification.

.. code-block:: text

   cycle        0        1        2        3
   PSEL         1        1        1        0
   PENABLE      0        1        1        0
   decode                x
   PREADY       0        0        1        0
   abort_valid  0        0        1        0       (write to ABORT)

A table access goes to the unit that owns the window as a one-cycle ``cfg_valid_<unit>`` pulse, with the word address
``PADDR[15:2]``, the write flag and the data held until the unit answers. ``PREADY`` follows one cycle after the unit's
``cfg_ready``, with the unit's ``cfg_rdata`` and ``cfg_error``. A table read therefore takes at least three wait states.

.. list-table:: Address decode
   :header-rows: 1

   * - byte address
     - goes to
   * - 0x0000 to 0x00FF, 0x0200 to 0x03FF
     - registers at 0x000 to 0x07C, PSLVERR elsewhere
   * - 0x0100 to 0x01FF
     - statistics
   * - 0x0400 to 0x09FF, 0x1000 to 0x1FFF
     - flow sequencer (programs, offset sets, retry state)
   * - 0x0A00 to 0x0AFF, 0x8000 to 0xBFFF
     - LLR mapper (LLR tables, defect bitmaps)
   * - 0x0B00 to 0x0BFF
     - threshold calibration (bias table)
   * - 0x2000 to 0x3FFF
     - decoder (code table, both passes)
   * - 0x4000 to 0x5FFF
     - RAID unit (stripe group and member tables)
   * - 0x0C00 to 0x0FFF, 0x6000 to 0x7FFF, 0xC000 to 0xFFFF
     - PSLVERR

A unit answers for every word of its window, so a hole inside a window is refused by the unit with ``cfg_error``. Writes
with ``PSTRB`` other than all ones, writes to ``ID``, ``CONFIG``, ``STATUS`` and ``CYCLE``, and every access in a
hole between windows are refused by the register block itself and never reach a unit.

A code-table write that the decoder accepts clears ``TABLE_VALID`` bit 0. One that the decoder refuses changes nothing,
in line with the rule that a refused code-table write changes nothing.

``ERR_CAUSE`` bits are set by one-cycle pulses on ``err_set``, the OR of the intake's, the flow sequencer's and the
AXI writer's causes, and cleared by writing ones. A pulse in the same cycle as
the clearing write wins, so no cause is lost. ``irq`` is a register that follows ``|(ERR_CAUSE & ERR_MASK)`` one cycle
later. ``STATUS`` and ``CYCLE`` are read straight from the status inputs and ``cycle_count``. ``CONFIG`` is a constant
built from the parameters.

Statistics
----------

``erf_stats`` keeps 39 counters of 32 bits: the 15 named ones, eight by outcome and 16 by latency bin. It watches
handshakes and events that already pass between the units, registers each as an increment and adds it to its
saturating counter in the next cycle, so no counter sits behind more than one adder. A window access is answered in the
cycle after ``cfg_valid``. A read returns the counter as it stood at the request, and a ``STAT_CLEAR`` write with bit 0
set clears every counter. Any other write, and a read above the last counter, answers ``cfg_error``.

A response is counted where it is decided. The intake drops a response whose tag is free or quarantined, or whose
context moved to a new generation before its last beat, and reports it on ``rsp_drop_valid``. Every other response
becomes a read-done event in the flow sequencer's queue. The engine either takes that event or drops it as stale,
because the step that issued the read can end while the event waits, and the flow sequencer reports which one in the
cycle after its selection. ``STAT_RESP_GOOD``, ``_SHORT``, ``_LONG`` and ``_FAIL`` count the taken events by their
status, and ``STAT_RESP_DROPPED`` counts both kinds of drop. The intake and the flow sequencer can each drop a
different response in the same cycle, so that increment is 0 to 2.

.. list-table:: Response inputs
   :header-rows: 1

   * - signal
     - from
     - meaning
   * - ``rsp_drop_valid``
     - intake
     - a response ended without a read-done event
   * - ``rsp_taken_valid``
     - flow sequencer
     - the engine took a read-done event
   * - ``rsp_taken_status``
     - flow sequencer
     - its status: OK, erased or all-zero (good), short, long or fail
   * - ``rsp_stale_valid``
     - flow sequencer
     - a read-done event was dropped as stale

The ``SHORT``, ``LONG`` and ``FAIL_STATUS`` causes of ``ERR_CAUSE`` come from the same taken events, so a response
dropped as stale sets no cause.

Completion queue
----------------

Records are kept in a single-port RAM of ``CONTEXTS`` words of 256 bits, which the RAM wrapper builds from macros at
``CONTEXTS`` = 32 and from flops at 16 contexts or fewer. The flow sequencer hands over a record that carries the
acceptance time in its latency field (bits 95:64), and the queue stores the record as it arrives.

The oldest record is read into a 256-bit head register, and the four beats are selected from it by a beat counter. In
the first cycle the head is valid, the latency is computed as ``cycle_count`` minus the stored acceptance time and
registered. Beat 0 is on the port in that cycle, so the latency is ready before beat 1 can be shown, and it is the
latency the specification defines. The data on the port changes only on a handshake, so it is stable under backpressure.

Reads take the RAM port ahead of writes. ``cq_ready`` is low in a cycle that reads the RAM or when the RAM is full. The
next record is read in the cycle the last beat of the head is accepted, so with ``m_cpl_tready`` held high a record
takes five cycles: four beats and one cycle for the RAM read. The queue holds ``CONTEXTS`` records in the RAM plus the
one in the head register.

Output buffer
-------------

The buffer has two page slots, each a single-port RAM of 128 Z bits. Each slot moves through four states.

.. list-table:: Slot states
   :header-rows: 1

   * - state
     - entered when
     - left when
   * - free
     - reset, bad CRC, ``ob_cancel``, ``ob_free_valid``
     - granted to the decoder
   * - fill
     - ``ob_gnt``
     - column 127 is written, or ``ob_cancel``
   * - check
     - column 127 is written
     - the CRC result, or ``ob_cancel``
   * - full
     - the CRC is good
     - ``ob_free_valid`` from the writer, or ``ob_cancel`` before the decode result is handed over

The decoder holds ``ob_req`` until ``ob_gnt``, which is high for one cycle and only while ``ob_req`` is high. The slot
granted last belongs to the decoder until it is freed, or until it is full and the flow takes the decode result
(``dd_valid`` and ``dd_ready`` high together). The buffer watches that handshake and records the handover in a flag of
its own. While the decoder holds its slot, a request is refused, so a decoder that asks too early waits and never gets a
second slot. The last grant is therefore always the slot that ``ob_cancel`` refers to. A cancel frees that slot in fill,
check or full, because a decode can be abandoned after a good CRC while its result is still pending. The decoder must
not cancel once it has handed the slot over with its result. A cancel that finds the slot free is ignored.

The check costs no throughput. The decoder asks for a slot only when its next decode has converged, hundreds of cycles
after its previous result was taken, so the check never delays a grant in normal operation. The writer still drains the
handed-over slot while the next page fills the other one.

The information columns must arrive in order, 0 to 127, because the CRC runs over them as they come. Each column is
registered and then written to the slot RAM. The RAM macros have no write mask, so the RAM word is the wider of Z and
128 bits. At Z = 64 two columns are collected before one word is written, at Z = 128 a column is a word, and at Z = 256
a column is a word that the writer reads as two beats.

.. list-table:: Slot RAM shape
   :header-rows: 1

   * - Z
     - word
     - words
     - columns per word
     - beats per word
   * - 64
     - 128 bits
     - 64
     - 2
     - 1
   * - 128
     - 128 bits
     - 128
     - 1
     - 1
   * - 256
     - 256 bits
     - 128
     - 1
     - 2

The writer's read port returns a beat two cycles after ``ob_rd_valid``: the RAM is read in the request cycle and the
beat is selected and registered in the next one.

CRC pipeline
~~~~~~~~~~~~

The CRC is checked without separating the stored CRC field from the data. We run the reflected CRC-32C register over all
16 Z bytes, field included. Feeding 32 bits into a 32-bit CRC register is the same as XORing them into it and feeding 32
zero bits. If the field holds the CRC of the data, the register before the field is the field XOR 0xFFFFFFFF, so the
register after the field is always 0xFFFFFFFF advanced by 32 zero bits (0xB798B438). Comparing the final register with
that constant is therefore exactly the check of the specification, and every column is treated alike.

One column of Z bits updates the register as ``new = A * old XOR B * column`` over GF(2), where ``A`` advances the
register over Z zero bits and column ``j`` of ``B`` is the register that a single one at bit ``j`` leaves after the rest
of the column. Both matrices are computed at elaboration by a constant function that steps the LFSR, so no table is
typed in. Only ``A * old`` depends on the register, so ``B * column`` is pipelined ahead of it.

.. list-table:: CRC stages
   :header-rows: 1

   * - stage
     - work
     - depth at Z = 256
   * - 1
     - ``B * column`` for each 32-bit chunk of the column, giving Z / 32 partial sums
     - XOR of up to 32 bits
   * - 2
     - XOR of the partial sums
     - XOR of 8 words
   * - 3
     - ``register = A * register XOR sum``, or ``A * 0xFFFFFFFF XOR sum`` on column 0
     - XOR of up to 33 bits

A column written in cycle ``t`` reaches stage 3 at the end of cycle ``t + 3``, and ``ob_crc_valid`` with ``ob_crc_ok``
is high in cycle ``t + 5`` for column 127. ``ob_cancel`` flushes the pipeline. The CRC module is a separate unit, so the
testbench can run it on the check string "123456789" at a width of 72 bits.

DRAM writer
-----------

A write request from the flow sequencer waits in a two-entry FIFO. When the head is valid, no commit is in progress, the
guard is idle and fewer than two writes are outstanding, the writer asks the flow sequencer to commit. The answer comes
one cycle later, and the address follows one cycle after a granted commit. A refused commit drops the request and frees
its slot without any bus traffic.

.. code-block:: text

   cycle        0        1        2        3        4        5
   commit_req   1        0        0        0        0        0
   commit_ack   0        1        0        0        0        0
   commit_ok    0        1
   AWVALID      0        0        1        0                          (AWREADY high in cycle 2)
   ob_rd_valid  0        0        1        1        1        1
   ob_rd_data                                       beat 0   beat 1
   WVALID       0        0        0        0        0        1

Beats are prefetched from the output buffer into a four-entry FIFO as soon as the commit is granted. A read is issued
only while the FIFO entries plus the reads in flight are fewer than four, which covers the two-cycle read latency and
the FIFO register, so the writer streams one beat per cycle without a bubble while ``WREADY`` stays high. ``WVALID`` for
a burst is raised only after its address has been accepted. This keeps the guard simple, because the fabric never holds
beats for an address it has not seen. The slot is freed once its last beat has left the buffer RAM, or when the commit
is refused.

Responses come back in order, since every burst has ID 0. A response pops the oldest outstanding write and sends the
``wr_done`` event. OKAY and EXOKAY are good. SLVERR and DECERR give ``wr_done_ok`` 0 and pulse the DRAM bit of
``err_set_axi``.

Write-burst guard
~~~~~~~~~~~~~~~~~

Three counters describe what the DRAM fabric has open: bursts whose address was accepted and whose last beat was not,
the beat number within the oldest of them, and responses still expected. They count handshakes at the ports in every
mode and are cleared only by ``rst_por``. When ``rst`` arrives without ``rst_por`` and the counters are not all zero,
the guard is armed. From the first cycle after reset the writer sends the owed beats with ``WDATA`` and ``WSTRB`` zero
and ``WLAST`` on the last beat of each burst, takes every response it is owed without sending an event, and starts no
new commit. The guard clears the cycle after both counters reach zero. ``guard_active`` drives ``STATUS.GUARD``.

For example, at Z = 64 a reset falls after 20 beats of burst A have been sent, while burst B's address has also been
accepted and neither response has arrived.

.. code-block:: text

   after rst   counters                  W channel                        notes
   cycle 0     bursts 2, beat 20, resp 2 beats 20 to 63 of A, WSTRB 0     WLAST on beat 63
   later       bursts 1, beat 0, resp 2  beats 0 to 63 of B, WSTRB 0      WLAST on beat 63
   later       bursts 0, resp 0          idle                             both responses taken
   next cycle  guard clears                                               a new commit may start

A response that arrives for the guard does not set ``ERR_CAUSE.DRAM``, because no job owns it. An address that was
offered but not accepted before the reset is forgotten, and since its beats were never sent, nothing is owed for it.

Checkers
--------

Each module has a bound checker in ``dv/sva``.

.. list-table::
   :header-rows: 1

   * - checker
     - properties
   * - ``erf_bus_regs_checker``
     - PREADY only in an access phase and never in its first cycle, PSLVERR only with PREADY, partial strobes refused,
       one cfg request at a time and one cycle long, ``irq`` follows the masked causes, quiet in reset
   * - ``erf_bus_cpl_checker``
     - beat stable while valid and not ready, TLAST on every fourth beat, quiet in reset
   * - ``erf_bus_obuf_checker``
     - columns in order to the decoder's own slot, reads and frees of full slots only, grants of free slots only, and
       no grant while the decoder holds a slot whose result has not been taken
   * - ``erf_bus_stats_checker``
     - every request answered in the next cycle, refusals as the window map says, reads return the counter, a clear
       only on a ``STAT_CLEAR`` write of bit 0, one increment per event, saturation held, a read-done event never
       both taken and dropped
   * - ``erf_bus_crc_checker``
     - a CRC result only three cycles after a last word that no reset or flush cut short
   * - ``erf_bus_axi_checker``
     - AW and W stable under backpressure, fixed AW fields, bursts inside the page, WLAST on beat Z exactly, no W before
       its address, at most two writes open, AWVALID the cycle after a granted commit and never otherwise, no address and
       only zero strobes while the guard is active
