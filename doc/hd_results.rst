Hard decoder results
====================

These are the hard decoder's targets as measured by ``make hd-targets`` at ``CIRC`` 256, with the default schedule
and a cap of 20 iterations. The model writes the codewords of the target seeds (1000 to 1999 at a raw bit error rate
of 1e-3, 2000 to 2999 at 2e-3, and so on up to 6e-3) with independent bit errors, and the simulator runs each set
through ``erf_hd_top`` with the input always valid and the output always ready. The scoreboard compared every output
bit and status field of all seven runs of 1,000 codewords with the model, and all seven passed. The testbench's
description of the runs is in ``dv/tb_hd/README.rst``, section *Target runs*. The whole target took 618 s with three
jobs.

.. list-table::
   :header-rows: 1

   * - target
     - measured
     - required
   * - line rate at 1e-3, 1,000 codewords
     - 144,000 beats in 144,000 cycles (100.00 %)
     - at least 99 %
   * - line rate without errors, the same 1,000 codewords
     - 144,000 beats in 144,000 cycles (100.00 %)
     - at least 99 %
   * - codewords decoded at 2e-3
     - 1,000 of 1,000 (100.0 %)
     - at least 99 %
   * - latency from the last input beat to the first output beat
     - at most 24 + 36 I cycles for I of 5 or more, 21 + 36 I for I of 2 to 4, 14 cycles for a frame that needs no
       decoding (worst excess -8 cycles)
     - at most 32 + 36 I cycles
   * - output against the model
     - every bit and status field of 7,000 packets
     - every bit and field

A codeword counts as decoded when its outcome is clean or corrected and its information bits are those sent. The
belief-propagation decoder is the model's floating-point sum-product decoder, fed the hard-decision LLR
``ln((1 - p) / p)`` with the sign of the received bit and stopped at zero syndrome or 50 iterations. It runs on the
same codewords in the model only.

.. list-table:: Frame error rate and mean iterations, 1,000 codewords per rate
   :header-rows: 1

   * - raw bit error rate
     - block frame error rate
     - block mean iterations
     - belief propagation frame error rate
     - belief propagation mean iterations
   * - 1e-3
     - 0
     - 2.02
     - 0
     - 1.90
   * - 2e-3
     - 0
     - 2.76
     - 0
     - 2.29
   * - 3e-3
     - 0.008
     - 3.63
     - 0
     - 2.96
   * - 4e-3
     - 0.023
     - 5.29
     - 0
     - 3.56
   * - 5e-3
     - 0.241
     - 9.30
     - 0
     - 4.33
   * - 6e-3
     - 0.810
     - 15.09
     - 0
     - 5.38

Frames that stop at the cap count 20 iterations. Past 4e-3 the bit-flipping decoder falls away quickly, while belief
propagation still decodes every codeword at 6e-3, so those frames become recovery jobs for Suhl-ERF.

The latency bound holds for a frame that finds the core and the output free. We take that to be the case when the
packet before it has left the output before the frame's last input beat. The runs from 2e-3 up start each packet
only once the one before it has left, so all their frames qualify, and so do all frames of the error-free run. In the
streaming run at 1e-3 none does, because the output of one codeword still runs when the next one ends, so its frames
are left out of the table below.

.. list-table:: Latency in cycles by iterations run, 6,001 frames
   :header-rows: 1

   * - iterations I
     - frames
     - least
     - median
     - most
     - bound 32 + 36 I
   * - 0
     - 1,000
     - 14
     - 14
     - 14
     - 32
   * - 2
     - 353
     - 77
     - 92
     - 93
     - 104
   * - 3
     - 1,094
     - 94
     - 114
     - 129
     - 140
   * - 4
     - 810
     - 130
     - 147
     - 165
     - 176
   * - 5
     - 508
     - 166
     - 183.5
     - 204
     - 212
   * - 6
     - 364
     - 202
     - 217.5
     - 240
     - 248
   * - 8
     - 231
     - 274
     - 302
     - 312
     - 320
   * - 10
     - 154
     - 346
     - 379.5
     - 384
     - 392
   * - 15
     - 41
     - 526
     - 561
     - 564
     - 572
   * - 20
     - 514
     - 713
     - 744
     - 744
     - 752

The report prints every I from 0 to 20. No frame stopped in its first iteration. Threshold 4 there leaves alone an
error that shares a check with another error, and at these rates nearly every codeword holds such a pair. A frame that stops in mid-iteration counts that iteration, so the spread within one I is the
point at which its syndrome became zero.
