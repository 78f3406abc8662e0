# Vauxite-TPC

Vauxite-TPC is a turbo product code decoder with sixteen Chase-II engines and
the matching systematic product encoder, for the read and write paths of a
tape drive. Rows and columns use extended BCH codes chosen per block, with up
to eight half-iterations, early termination, line skipping and pattern
reduction. Everything runs on one clock of 425 MHz in ASAP7.

```
             APB ──► vx_apb_regs ──► descriptor queues (decoder, encoder)
                                          │                    │
 LLR in (128) ──► vx_input_formatter ──► vx_soft_array ◄──► vx_engine x16
                        │                 3 buffers          │
                        └──► vx_iteration_scheduler ◄──► vx_convergence_ctrl
                                          │
 decoded out (64) ◄── vx_output_unit ◄────┘

 encoder in (64) ──► vx_product_encoder ──► encoder out (64)
```

## Features

- Component codes (64,57), (128,120) and (256,239) extended BCH, row and
  column codes chosen separately in each block's descriptor.
- Chase-II decoding with 8, 16 or 32 test patterns, exact competitor metric
  for every position, alpha and beta tables per half-iteration.
- Up to eight half-iterations, early exit, zero-iteration exit of clean
  blocks, line skipping and pattern reduction, with an engine enable counter
  that the model predicts exactly.
- Triple-buffered transposable soft array, so loading, decoding and
  unloading overlap.
- Erasure flags, erasure overload detection, framing checks with start
  markers on every stream.
- Systematic product encoder with the same interleave as the decoder.
- APB register block with descriptor queues of four, statistics, interrupts
  and a consistent read of the last status record.

## Documents

| document | content |
|---|---|
| doc/interface.rst | ports, streams, registers, reset, framing |
| doc/decoding.rst | every bit-exact rule shared by the RTL and the model |
| doc/microarchitecture.rst | units, buffer ring, schedule, unit interfaces |
| doc/design_review.rst | review findings and the tests that cover them |
| sw/vx_tpc_regs.h | register header for software |
| tools/README.rst | the tools behind each make target |

## Building and testing

The test command is

    make ci

which runs the model's self-test against galois (`model-test`), `lint`,
`test`, `elab`, `coverage`, `formal` and `mutants`.
`.ci/run` installs the Python packages (numpy and galois, pinned in
`dv/model/requirements.txt`) into `build/venv` and calls it. The release
targets `synth` and `pnr` and the model's
figures `model-gap` and `model-power` run outside CI. `tools/README.rst`
names the tool behind each target.

Tests are listed in `dv/tests.txt` and their inputs are written by the
model on fixed seeds into `build/` before every run. The mutant table, with
the old and new text of every fault and the test that kills it, is
`dv/mutants/table.tsv`. These are deliberate test bugs, applied only to
copies of the tree.

## Measured results

Each figure names the make target that measured it. Targets of the
requirements are given beside the result and are never adjusted to it.

| figure | target | result | make target |
|---|---|---|---|
| decoded user data, (256,239)-squared, 8 half-iterations, early termination off, 10% stalls on both streams | at most 7,587 cycles per block (400 MB/s at 425 MHz) | 5,396 cycles per block, 562 MB/s | `make test` (top_throughput) |
| encoder user data, (256,239)-squared, 30% valid and 25% ready | at most 7,587 cycles per block | 5,278 cycles per block | `make test` (encoder_backpressure) |
| engine enable count against the baseline, 200 (256,239)-squared blocks at 4.9 dB, 2.995 half-iterations on average (model) | at most 35% | 33.9% | `make model-power` |
| engine enable count against the baseline, first 20 of those blocks (RTL, every block equal to the model) | at most 35% | 33.5% | `make test` (top_power) |
| Eb/N0 gap at output BER 1e-5, (64,57)-squared, fixed against floating point | at most 0.25 dB | 0.14 dB | `make model-gap` |
| line and branch coverage of the RTL, Verilator | 90% | 96.1% of lines, 98.7% of branches | `make coverage` |
| cover points of the test plan | all | 42 of 42 hit | `make coverage` |
| proofs (SymbiYosys) | pass | 14 of 14 pass, depths in `dv/formal/*/README.rst` | `make formal` |
| mutants | at most two waived survivors | 30 of 30 killed, none waived | `make mutants` |
| vx_tpc synthesis, slow corner, 2,350 ps | no negative setup slack | met: +78 ps by the layout estimate, +66.1 ps with ideal clocks, 1,394,929 cells, 279,071 flops, 320 macros | `make synth` |
| vx_engine layout, WC and BC corners | every net routed, no DRC, no negative slack, equivalent | met: setup +454 ps (WC), hold +19 ps (BC), routed netlist proved equal | `make pnr` |

`syn/README.rst` has the synthesis and layout tables and
`dv/model/results.rst` the model figures with the settings behind them.
The model's recommended descriptor is alpha 3, 5, 7, 9, 11, 13, 15, 15,
beta 1, 1, 2, 2, 3, 3, 4, 4, p of 4, skip threshold 2, reduced p of 3 at
eight failing lines.

## Known issues

No test of the suite fails. The following checks are missing, incomplete
or below what a release needs.

| item | reason |
|---|---|
| layout of the whole design and of every unit but the engine | `make pnr` takes only `vx_engine` through layout. The soft array holds 208 macros and the encoder 32, which the macro placement script cannot place yet |
| engine layout figures | taken before the last pipelining of the engine's extrinsic stage and pattern lookup, so they are from an earlier RTL |
| netlist simulation, start from X, full-design equivalence | not run. `make pnr` proves only the routed engine equal to its RTL |
| one path of the synthesis layout estimate | `u_array.read_data` to the engine intake shows -35 ps in the path list while the summary meets the clock by 78 ps |
| engine storage | about 33 kbit of RAM and 15,000 flops per engine, about three times the architecture's estimate, so the design holds about 279,000 flops |
| `s_enc_tready` | depends on the encoder descriptor queue through a few gates, not on registers alone |
| proofs are bounded | depths are stated in `dv/formal/*/README.rst`. The success proof covers (64,57)-squared blocks with one decision bit per half-iteration, and the completion proof uses a stand-in convergence controller for limits 0 and 1 |
| `STAT_ENABLE_HI` | never non-zero in a test, because it needs 2^32 enabled cycles |
| power margin | 33.9% against 35% comes mostly from skipping. Pattern reduction saves nothing in (256,239) mode, where a slot is 32 cycles for every p |
| coding gain below 1e-5 | the gap to floating point widens to about 0.2 dB near 2e-6 |
| `top_power` | runs 20 of the 200 blocks of the model's power figure |
| erasure overload marking | an overloaded block marks every heavy row, including heavy rows whose erasures lie only in columns that are not stuck |
| structural warnings | the elaboration check reports four same-edge warnings on the reset synchronizer and the engine clock-gate enables, which were read and judged harmless because the gate latches its enable |
