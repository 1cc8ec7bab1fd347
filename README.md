# Sunrise-NPU

Sunrise-NPU is an on-device transformer training engine in SystemVerilog. It
runs a whole training step of a decoder layer from a program in its own
scratchpad, with no host in the loop, while inference jobs keep reading the
last committed weights. Frozen base weights are INT8, trainable adapters and
norm parameters are Q16.16 masters fed to the array as INT16 working copies,
and a commit flips every updated tensor to its new version in one cycle.

```
            AXI4-Lite (32-bit)                        AXI4 manager (128-bit)
                  |                                            ^
       +----------v----------+    resolve, dirty     +---------+--------+
       |  command processor  |<--------------------->|       DMA        |
       |  registers, 2 rings,|      +-------------+  |  2-D moves, 16+16|
       |  2 job contexts,    |<---->|   tensor    |  |  bursts, 4 KB    |
       |  sequencer, commit  |      |   version   |  +---------+--------+
       +--+-------+------+---+      |   table     |            |
    ops / |       |      |          +-------------+            |
    stop  v       v      v                                     |
   +------+---+ +-+------+--+ +-----------+                    |
   | operand  | |  vector   | | optimizer |                    |
   | stager   | |  unit     | | momentum  |                    |
   +----+-----+ +-----+-----+ +-----+-----+                    |
        v             |             |                          |
   +----+-----+       |             |                          |
   |  matrix  |       |             |                          |
   |  array   |       |             |                          |
   +----+-----+       |             |                          |
        |             |             |                          |
   +----v-------------v-------------v--------------------------v--+
   |     scratchpad: 16 banks of 64-byte lines, 10 requesters     |
   +--------------------------------------------------------------+
```

## Builds

| parameter | large (phone) | small (glasses) |
|---|---|---|
| `ARRAY` | 32 x 32 PEs | 8 x 8 PEs |
| `SPAD_BYTES` | 2 MiB | 256 KiB |
| `VEC_LANES` | 16 | 4 |

Both builds come from one tree. `rtl/snr_npu_large.f` and
`rtl/snr_npu_small.f` list the sources and carry the top parameters as `-G`
lines. The top module is `snr_npu_top`.

## Features

- Command processor with AXI4-Lite registers, one descriptor ring per job
  class with doorbell, wrap bits and status write-back, interrupt causes,
  programs in scratchpad with LOOP and argument registers, per-class
  wait-mask scoreboards, preemption of training by inference at work-unit
  boundaries with resume from the recorded index, COMMIT with write drain and
  a one-cycle flip, abort, error capture and statistics counters.
- Tensor version table with 64 entries, versioned and scratch kinds, overlap
  checks, per-class resolution, inference pin, flip and discard.
- DMA with 2-D strided moves in both directions, INCR bursts that never cross
  4 KB, 16 read and 16 write bursts in flight, WSTRB tails, per-class error
  flags and outstanding counts, and a control port for descriptors, status
  words and program preload.
- Scratchpad of 16 single-port banks with an XOR-folded bank hash,
  round-robin grant per bank, fixed read latency and read-modify-write for
  partial lines, on the ASAP7 fakeram macros.
- GEMM in A x B, A^T x B and A x B^T at full rate through double-buffered
  corner turns, INT8 operands with shift, 48-bit accumulation and pipelined
  requantization with saturation.
- Vector unit with per-class double-buffered interpolated tables (exp,
  reciprocal, rsqrt, GELU with derivative), causal softmax forward and
  backward, LayerNorm forward and backward, GELU, MSE gradient with a
  saturating 64-bit loss register, and elementwise ops.
- Optimizer with gradient accumulation and SGD with momentum, INT16 working
  copy, gradient norm and step-invalid flags.

The interface, registers, op formats and arithmetic are specified in
`doc/interface.rst`. The C register header is `sw/snr_npu_regs.h`.

## Running

`make test` runs every check that CI runs. It needs Verilator 5.052, slang,
Yosys with read_slang, g++ and Python 3 with NumPy.

| target | what it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang on both builds |
| `make elab` | Yosys elaboration of both builds, failing on latches, loops, undriven or multiply driven nets |
| `make test` | model self-tests, reference-layer checks, the step program on the model, unit testbenches, top-level tests (small build) |
| `make mutants` | the 30 planted one-line faults of `dv/mutants/mutants.tsv`, each against its test |
| `make formal` | SymbiYosys proofs at small sizes |
| `make coverage` | line, branch and cover-point coverage of every testbench |
| `make model` | Murphi models of the commit, abort and preemption protocol (outside CI) |
| `make perf` | utilization and inference-latency runs on the large build (outside CI) |
| `make grad` | one step's gradients on the model against the NumPy float64 layer (outside CI) |
| `make train20` | twenty steps of the reference layer on the large build against the model (outside CI) |
| `make synth`, `make pnr`, `make gate` | ASAP7 synthesis, layout and the gate-level reset check (outside CI) |

CI runs `.ci/run`, which installs its packages and runs lint, elab, test,
mutants, formal and coverage.

## Measured results

| figure | target | measured | make target |
|---|---|---|---|
| array utilization, 512 x 512 x 512, A x B (INT16 x INT8) | at least 85% | 95.7% | `make perf` |
| array utilization, 512 x 512 x 512, A x B^T (INT16 x INT8) | at least 85% | 95.7% | `make perf` |
| array utilization, 512 x 512 x 512, A^T x B (INT16, INT32 out) | at least 85% | 99.5% | `make perf` |
| first inference DMA after its doorbell, training GEMM with K = 4,096 in flight | within 5,000 cycles | 124 cycles | `make perf` |
| the same, doorbell during the shadow write-back | within 5,000 cycles | 316 cycles | `make perf` |
| the same, doorbell around the commit flip (nine times) | within 5,000 cycles | 305 cycles at worst | `make perf` |
| one step's gradients against NumPy float64, every trainable tensor | at most 2^-7 normalized error | 2^-8.97 at worst (model) | `make grad` |
| one training step of the mini case (T = 32, D = 64) on the RTL | bit for bit with the model | matches | `make test` (`step_mini`) |
| twenty steps of the reference layer (T = 128, D = 256) on the large-build RTL, an inference job in each step | bit for bit with the model in loss and every parameter | 20 of 20 steps match, loss down 41.6%, inference first load 81 to 412 cycles after its doorbell | `make train20` |
| RTL line and branch coverage | 90% | 99.9% lines, 99.0% branches | `make coverage` |
| mutants | every one caught, at most two waived | 27 killed, 2 proved equivalent, 1 waived | `make mutants` |
| formal proofs (FIFO, arbiter, scratchpad, version table, command processor) | every task passes | 18 tasks pass, proofs unbounded by k-induction or pdr | `make formal` |
| small build, synthesis at the slow corner (WC) | no negative slack at 3,125 ps | +558 ps, 1.26 M cells | `make synth-small` |
| large scratchpad alone, synthesis at WC | no negative slack at 3,125 ps | +352 ps | `make synth-large.snr_spad` |
| DMA op engine, routed at WC and BC | routed, no DRC, no negative slack | routed, 0 DRC, setup +544 ps, hold +30 ps | `make pnr-small.snr_dma_op` |

The gradient figure is measured on the reference model. The RTL matches the
model bit for bit on the mini step and on all twenty steps of the reference
layer. A reference step takes about 2.46 million cycles, and `make train20`
ran for 88 minutes here. The figures of `make synth`,
`make pnr` and `make gate` and what was not run are in
`doc/implementation.rst`.

Layout runs unit by unit. The small build is 1.26 million cells after
synthesis and every top-level unit is over 40,000 cells, so the units need
reduced sizes or a further split before `make pnr` can take them.

## Known issues

- A reference-layer step takes about 2.46 million cycles on the large
  build, about five times a budget of roughly 450,000. The units mostly run
  one after another (DMA busy 56%, GEMM 29%, vector 23%, optimizer 3%), so
  the step program's scheduling rather than the RTL sets the figure.
- The large build was not synthesized whole. Mapping a PE takes about 8.5 s
  here, so the 1,024-PE array alone needs hours. Only the large scratchpad
  was synthesized.
- No top-level unit was laid out. Routed results exist only for the DMA op
  engine and the round-robin arbiter.
- The worst paths after synthesis run from a unit's scratchpad request
  through the bank arbiter back to its ready (optimizer and stager address
  walkers, +558 ps before placement). They are likely to fail first after
  placement, and a register slice on each scratchpad request port would cut
  them.
- INT32 GEMM outputs run at full rate from K of about 4 x ARRAY rather than
  from 2 x ARRAY, which the 2 x ARRAY skid buffer was sized for (K = 64
  gives 73% in the large build), because skid-buffer credits return only
  after the output pipeline.
- The vector unit waits 10 to 30 cycles at each pass boundary for the row's
  scalars, so a micro-batch of the reference layer takes about 120,000
  vector cycles against a budget of 70,000 to 110,000.
- The optimizer takes 11.7 cycles per 32-element group on an update, where
  its arithmetic alone would allow about 8.
- Mutant 32 (command processor) is waived on an argument, not proved
  equivalent (see `doc/mutants.rst`).
- A shadow configuration write in the exact cycle a training job starts is
  forwarded by the design, but no test provokes that cycle.
- Statistics and register polish beyond the counters listed in
  `doc/interface.rst` are not built.

## Documents

| document | contents |
|---|---|
| `doc/interface.rst` | ports, registers, rings, op formats, numerics, errors |
| `doc/design_review.rst` | faults found in the plan, their fixes and covering tests |
| `doc/verification.rst` | top-level testbench and test plan |
| `doc/protocol_model.rst` | Murphi models and the decisions they forced |
| `doc/workload.rst` | the decoder-layer step program |
| `doc/command_processor.rst`, `doc/version_table.rst`, `doc/dma.rst`, `doc/scratchpad.rst`, `doc/gemm.rst`, `doc/vector_unit.rst`, `doc/optimizer.rst` | unit designs |
| `doc/implementation.rst` | synthesis, layout and timing |
| `doc/coverage.rst`, `doc/mutants.rst`, `doc/formal.rst` | coverage figures, the mutant table and the formal proofs |
| `doc/reference_layer.rst` | the NumPy float64 reference layer |
