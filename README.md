# Suhl-ERF 1.0

Suhl-ERF is the read-recovery engine of a 16-channel TLC/QLC NVMe SSD controller. It takes pages that the main read
path's hard decoder failed, re-reads them through the flash channel sequencer in up to 32 recovery contexts, decodes
them with a run-time-loaded QC-LDPC layered offset min-sum decoder, and writes corrected pages to buffer DRAM. Every job
ends in exactly one completion record. The RTL is Verilog-2005, the testbench SystemVerilog, and the reference model
Python.

This is release 1.0. The `ID` register reads 0x45524610, the identifier ERF with major version 1 and minor version 0,
and `sw/erf_regs.h` gives the same fields to firmware.

```
              APB4                         job queue (AXIS 64)            completion queue (AXIS 64)
               |                                 |                                 ^
         +-----v------+   tables    +------------v-------------+   records   +-----+------+
         | erf_regs   |------------>| erf_flow_seq             |------------>| erf_cpl    |
         | registers  |  settings   | contexts, step engine,   |             +------------+
         +------------+             | budgets, deadlines,      |<--- bias ---+------------+
                                    | abort, buffer allocator  |             | erf_thr_cal|
                                    +--+-------+--------+---+--+             +------------+
                          read groups  |       | decode |   | DRAM write
                              +--------v-+     | cmds   |   +---------------------+
 descriptors (AXIS 64) <------| read      |    |        |                         |
                              | issuer    |    |  +-----v--------+   +-------------v--+
                              +-----+-----+    |  | erf_ldpc_dec |-->| erf_obuf       |
                               tags |          |  | layered      |   | 2 slots, CRC32C|
                              +-----v-----+    |  | min-sum      |   +-------+--------+
 read data (AXIS 128) ------->| intake    |    |  +--+------+----+           |
                              +-----+-----+    |     |      |        +-------v--------+
                                    | beats    |     |      |        | erf_axi_wr     |--> AXI4 write (128)
                              +-----v---------+|     |      |        | burst guard    |
                              | erf_soft_asm  |<-----+      |        +----------------+
                              | 4 soft buffers| columns     |
                              +---------------+       +-----v------+
                                                      | erf_llr_map|
                                                      | LLR tables,|
                                                      | defects,   |
                                                      | tally      |
                                                      +------------+
```

## Features that work

- Job intake with every bad-job rule of the specification, up to `CONTEXTS` jobs at once, one step engine with
  per-context generations, deadlines and abort by tag compared in parallel, and exactly one completion per job.
- Step programs with hard retry (offset-set entry or adaptive offsets), soft reads of 3, 5 or 7 reads with extension
  around the recorded center, threshold sweep with a fixed-point parabolic valley fit, neighbor-wordline read, LLR
  calibration from the decoder's per-buffer tally, and stripe rebuild.
- Retry state per channel, die, plane and page type (seeded at start, written back on success) and the signed
  correction-count bias per page type, threshold and log-ratio bin after every failed decode.
- Read issuer with a 64-tag pool, per-channel caps, a budget check before every read, and tag quarantine after a block
  reset. Intake at 128 bits per cycle with no backpressure, packet checks (short, long, fail status), and erased and
  all-zero classification.
- Soft assembler with four single-port buffers and load-or-add decided on arrival. LLR mapper with
  static and calibrated tables, a neighbor-conditioned class, defect bitmaps and a per-buffer decision tally.
- LDPC decoder: code table loaded over APB, one circulant of Z lanes per cycle, 9-bit posteriors with a selectable
  scaled minimum and doubled channel gain (`DEC_OFFSET`), pass 2 overlapping the next layer's pass 1, a column
  scoreboard, first syndrome weight during iteration 1, early escalation to the RAID step, a member mode that folds
  only good members into the accumulator, and abort within its pipeline.
- RAID unit with the stripe map, two accumulators granted in request order, members read into two landing buffers
  that are refilled as soon as their member is folded in, each member hard-decoded before it is folded in, and the
  rebuilt page decoded as a hard input.
- Two-slot output buffer with CRC-32C check, AXI4 writer with one burst per page and a write-burst guard that survives a
  block reset. APB registers with PSLVERR on refused accesses, statistics counters, and a C register header in
  `sw/erf_regs.h`, which `make lint` compiles with static checks and the top-level test `top_register_map` reads
  through DPI-C to walk every register and table window against the interface document.

Place and route (`make pnr`, outside CI) lays the design out unit by unit, because `erf_top` synthesizes to about
368,000 cells at CIRC 64, far past the 40,000 up to which a block is laid out whole. Each of its 13 units is laid out
from the one `syn/config.mk` and `syn/erf.sdc`, signed off at the slow and the fast corner, and its routed netlist is
proved equal to its RTL. `erf_top` itself holds only the wiring between the units, and `make pnr` fails if a unit
module of the synthesized top is not laid out. [doc/layout.rst](doc/layout.rst) describes the flow and its results, and
[doc/known_issues.rst](doc/known_issues.rst) lists the targets that are missed with everything else that is open.

## Hard decoder

The repository holds a second block, `erf_hd_top`, the main read path's hard LDPC decoder on the same code. Every
codeword read from NAND passes through it at 256 bits per cycle. It corrects what it can by bit flipping on the hard
bits and sends the information bits on with a status record, and a codeword it cannot correct is reported as
uncorrectable so that firmware can queue the page on Suhl-ERF. This is its release 1.0, and its `ID` register says
so. Its targets are measured and met, `make coverage` reports it as the unit `hd`, and `make formal` proves its ring
of roles, one output packet per input packet in input order, and no change after the zero-syndrome commit. It is
synthesized at full size (`make synth-hd`), its CIRC 64 netlist passes at gate level, and it is laid out unit by unit
at CIRC 64 (`make pnr-hd`, within `make pnr`), where every unit signs off. The misses and
weaknesses are listed in [doc/known_issues.rst](doc/known_issues.rst), section Hard decoder.

```
    APB4                                   codewords in (AXIS 256)            information bits out (AXIS 256)
     |                                              |                                  ^  status record in TUSER
+----v----------+  column table  +------------------v--+                     +---------+---------+
| erf_hd_regs   |--------------->| erf_hd_in           |  beats, both arrays | erf_hd_out        |
| settings,     |  +-----------+ | framing, ones count,|-------+             | CRC-32C, changed- |
| schedule,     |->|erf_hd_    | | arrival syndrome    |       |             | cell counts,      |
| statistics    |  |coltab     | +----------+----------+       |             | record            |
+---------------+  +-----+-----+            | handover         |             +---------^---------+
                         |       +----------v------------------v----------+           | drain reads
                         +------>| erf_hd_frames                          |-----------+
                          groups | four buffers in a ring of roles:       |
                                 | fill, wait, decode, drain              |
                                 +----------------+-----------------------+
                                                  | group reads, decision commits
                                          +-------v---------+
                                          | erf_hd_core     |
                                          | 1,024 cells per |
                                          | cycle, syndrome |
                                          | in flops        |
                                          +-----------------+
```

Features that work, each tested at CIRC 64, 128 or 256 against the block's bit-exact reference model:

- APB4 registers with PSLVERR: identifier, build parameters, enable refused without a loaded code table, the column
  table and the 32-entry threshold schedule written only while the block is disabled and empty, iteration cap up to
  31, erased and all-zero limits, error causes with a mask and `irq`, and statistics by outcome, iterations, input
  stall, output hold and dropped beats, all given to firmware by the C register header `sw/erf_hd_regs.h`, which the
  register test reads.
- Input at 256 bits per cycle with no idle cycle between packets, a first-beat flag and resynchronization after reset,
  short and long packets, ones counts for erased and all-zero pages, and the arrival syndrome built with rotators as
  the beats arrive.
- Four frame buffers that take the roles fill, wait, decode and drain in input order, and a frame that needs no
  decoding passing the core.
- Bit-flip core of 1,024 cells per cycle (36 cycles per iteration at CIRC 256) with the syndrome in flops, a stale
  window of 6 steps, the zero-syndrome stop with later commits squashed, the no-progress stop over the rest of the
  schedule, and the iteration cap.
- Output of one information beat per cycle with the parity read through idle banks, CRC-32C at 256 bits per cycle,
  counts of cells changed 0 to 1 and 1 to 0, and the status record on the last beat.
- The block's tests run in `make test`, and its lint and elaboration at all three sizes in `make lint` and `make elab`.
  Its 16 mutant rows are in the one table and run in `make mutants` (11 killed, 4 proved equivalent, 1 waived).
  The interface is in [doc/hd_interface.rst](doc/hd_interface.rst), the units in [doc/hd_units.rst](doc/hd_units.rst)
  and the testbench in [dv/tb_hd/README.rst](dv/tb_hd/README.rst).

Its targets were measured at CIRC 256 with the default schedule and a cap of 20, on 1,000 codewords per raw bit error
rate from the model's target seeds. The line-rate runs keep the input always valid and the output always ready, and the
other runs send each codeword once the one before it has left. The scoreboard matched every output bit and status
field of the 7,000 packets with the model. The full tables are in
[doc/hd_results.rst](doc/hd_results.rst).

| figure | measured | target | measured by |
|---|---|---|---|
| input beats per cycle at 1e-3 | 144,000 in 144,000 cycles (100.00 %) | at least 99 % | `make hd-targets` |
| input beats per cycle without errors | 144,000 in 144,000 cycles (100.00 %) | at least 99 % | `make hd-targets` |
| codewords decoded at 2e-3 | 1,000 of 1,000 | at least 99 % | `make hd-targets` |
| frame error rate at 1e-3 / 2e-3 / 3e-3 / 4e-3 / 5e-3 / 6e-3 | 0 / 0 / 0.008 / 0.023 / 0.241 / 0.810 | printed beside belief propagation | `make hd-targets` |
| mean iterations at the same rates | 2.02 / 2.76 / 3.63 / 5.29 / 9.30 / 15.09 | printed beside belief propagation | `make hd-targets` |
| belief propagation on hard-decision LLRs, model only | frame error rate 0 at every rate, 1.90 to 5.38 iterations | reference | `make hd-targets` |
| last input beat to first output beat, core and output free | at most 24 + 36 I cycles (14 without decoding), worst excess -8 cycles over 6,001 frames | at most 32 + 36 I | `make hd-targets` |
| full-size synthesis, CIRC 256, ASAP7 slow corner | 462,503 cells, 93,593 um2, 128 RAM macros, 450 MHz met by 218 ps (layout estimate) | 450 MHz | `make synth-hd` |
| synthesized block at gate level, CIRC 64 | reset from X and the block test `hd_outcomes` passed | pass | `make pnr` |
| place and route at CIRC 64, unit by unit (core module by module) | 11 of 11 units signed off: no DRC violation, no open net, no slew or capacitance violation; 630,280 cells, 192 RAM macros, 90,187 um2 in all | every net routed, no DRC violation, no negative slack | `make pnr` |
| worst slack over the units, slow corner (WC) | setup 225 ps (frame buffers), hold 6.55 ps (core control) | no negative slack | `make pnr` |
| worst slack over the units, fast corner (BC) | setup 582 ps (frame buffers), hold 0.61 ps (core control) | no negative slack | `make pnr` |
| routed netlists proved equal to the RTL | 11 of 11 units | every unit | `make pnr` |
| line and branch coverage of `rtl/hd`, block tests at CIRC 64 | 606 of 606 lines, 184 of 186 branches after exclusions; 37 of 38 cover points hit, 1 excluded | 90 %, every cover point of the test plan | `make coverage` |
| proofs at CIRC 64 | ring of roles, in-order output packet per input packet, no change after the zero-syndrome commit or before the drain: 4 of 4 proved without a depth bound | proved | `make formal` |
| mutant rows of the block | 16 rows, 8 in control logic: 11 killed, 4 proved equivalent, 1 waived | every row killed or settled | `make mutants` |

## Building and testing

The checks run with `make`. The tool commands, their versions and which tool runs each step are in
[tools/README.rst](tools/README.rst), and the targets in [doc/build.rst](doc/build.rst).

```
make mutants lint elab test coverage formal
```

This is the command that CI runs, through `.ci/run`. The reference model needs Python 3 with NumPy and SciPy.

## Documents

| document | contents |
|---|---|
| [doc/interface.rst](doc/interface.rst) | ports, registers, tables, descriptors, records, reset, decoding rules |
| [doc/units.rst](doc/units.rst) | signals between the units |
| [doc/hd_interface.rst](doc/hd_interface.rst), [doc/hd_units.rst](doc/hd_units.rst) | the hard decoder's ports, registers, rules and units |
| [doc/hd_results.rst](doc/hd_results.rst) | the hard decoder's measured targets |
| [doc/calibration_rules.rst](doc/calibration_rules.rst) | integer rules of soft reads, sweep, fit and LLR calibration |
| [doc/design_review.rst](doc/design_review.rst) | design-review findings, their fixes and covering tests |
| [doc/known_issues.rst](doc/known_issues.rst) | open items, missed targets and failing tests |
| doc/flow.rst, io.rst, soft.rst, cal.rst, ldpc.rst, raid.rst, bus.rst | unit designs |
| [doc/timing.rst](doc/timing.rst) | synthesis figures and the paths fixed |
| [doc/layout.rst](doc/layout.rst) | unit-by-unit layout, its sign-off checks and results, gate-level runs |
| [dv/README.rst](dv/README.rst) | testbench, models and test plan |
| [model/README.rst](model/README.rst) | reference model |

## Measured results

| figure | measured | target | measured by |
|---|---|---|---|
| decoder cycles per iteration, shipped code table | 576, no stall, at CIRC 64, 128 and 256 | 576 | `make test-ldpc_dec_c256` |
| ten iterations after the last soft beat, CIRC 256 | 5,965 cycles, no stall | at most 6,400 | `make test-top_dr10_ten_iterations` |
| lone rebuild, 4 survivors, first member read to record, CIRC 64, latency 770 | 6,202 to 6,229 cycles (7.4 member-read times of 842) | at most 6,926 | `make test-top_dr9_raid_width4_time` |
| lone rebuild, 31 survivors, same conditions | 35,419 and 35,423 cycles (42.1 member-read times) | at most 36,626 | `make test-top_dr9_raid_width31_time` |
| stressed pages recovered, adaptive program, CIRC 256 | 296 of 300 (98.7 %) | at least 97 % | `make targets` |
| median NAND reads per recovered page, adaptive program | 3 | at most 5 | `make targets` |
| latency p50 / p90 / p99, adaptive program | 111,647 / 200,442 / 452,711 cycles | printed beside the static program | `make targets` |
| latency p50 / p90 / p99, static program | 267,788 / 357,175 / 401,885 cycles (257 of 300 recovered, median 11 reads) | reference | `make targets` |
| full-size synthesis, ASAP7 slow corner | 573,650 cells, 177,940 um2, 309 RAM macros | | `make synth-full` |
| clock, layout estimate of synthesis | 450 MHz met by 7 ps | 450 MHz | `make synth-full` |
| clock, ideal wires before repair | worst endpoint -27 ps (flow sequencer, from the decode-result queue's head through the event selection into the allocator's grant queue), total negative slack -112 ps, every other unit met | no negative slack (missed) | `make synth-full` |
| place and route at CIRC 64, unit by unit | 13 of 13 units signed off: no DRC violation, no open net, no slew or capacitance violation; 506,599 cells, 123 RAM macros, 102,685 um2 in all | every net routed, no DRC violation, no negative slack | `make pnr` |
| worst slack over the units, slow corner (WC) | setup 116 ps (flow sequencer), hold 12.9 ps (decoder) | no negative slack | `make pnr` |
| worst slack over the units, fast corner (BC) | setup 490 ps (flow sequencer), hold 2.79 ps (threshold calibration) | no negative slack | `make pnr` |
| routed netlists proved equal to the RTL | 13 of 13 units | every unit | `make pnr` |
| synthesized top at gate level, CIRC 64 | reset from X and one top-level test passed | pass | `make pnr` |

The latencies are those of a stream of 300 jobs on six dies that share one decoder, so each includes the decoder time of
other dies' jobs. Full size is CIRC 256, CONTEXTS 32, SOFT_BITS 3 and STRIPE_MAX 31. The synthesis and gate-level
figures and the layout figures of both blocks come from one run of `make synth` and then `make pnr` on a clean
checkout of the current RTL, which passed. `make targets` last ran before the flow sequencer's decision stage moved its
decoding of each event one stage earlier, and it was not run after that change or after the later ones, which change
the counting of stale responses, the soft assembler's quiet buffers, the reset of `QUARANTINE` and the place of the
error-cause OR. Its figures came out the same as in the
release run. The rebuild times come from the tests named beside them. The two decoder rows were not run again.
The per-unit layout figures are in [doc/layout.rst](doc/layout.rst) and the per-unit synthesis
figures in [doc/timing.rst](doc/timing.rst).
