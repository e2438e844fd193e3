# Alruba-AVC

Alruba-AVC is an H.264/AVC High-profile intra-only encoder IP in SystemVerilog. It reads NV12
frames from memory over AXI4, codes 4:2:0 8-bit video up to 7680x4320 at 60 frames per second on
one 533 MHz clock on ASAP7, and writes an Annex B byte stream into a ring buffer over AXI4. The
host drives it through APB4 registers and one level interrupt. Its decision and entropy-coding
algorithms follow the 4320p60 H.264/AVC intra-frame encoder chip paper (sections II and III):
coarse-to-fine mode decision, interlaced block reordering, probability-based reconstruction, and
a four-bin CABAC with pre-normalization, hybrid path coverage and a split bypass channel.

```
            APB4 + IRQ                 AXI4 read 128                      AXI4 write 64
                |                          |                                   ^
           +----v-----+   frame   +--------v--------+                          |
           | alr_regs |---------->|    alr_fetch    |  row buffer        +-----+-----+
           +----------+           +--------+--------+                    |  alr_nal  |
                                           | rows                        +-----^-----+
                                  +--------v--------+                          | bytes
                                  |     alr_cd      |  SAD, ranking      +-----+-----+
                                  +--------+--------+                    | alr_cabac |
                                  +--------v--------+  QP                +-----^-----+
                                  |     alr_rc      |<---- bits ---------------+ | bins
                                  +---+---------+---+                    +-----+-----+
                                      |         |                        |  alr_se   |
                              +-------v--+   +--v---------+   levels     | (6 slots) |
                              |  alr_fd  |<->|  alr_rec   |------------->|           |
                              +----+-----+   +-----+------+              +-----^-----+
                                   |   alr_nbr top lines |                     |
                              +----v---------------------v+   +------------+   |
                              |          alr_nbr          |<--| alr_chroma |---+
                              +---------------------------+   +------------+
```

## Features

The list states what works in this tree today. Everything else in the requirements is listed
under known issues.

- Every unit is present under `alr_top` with its final ports: `alr_regs`, `alr_fetch`, `alr_cd`,
  `alr_rc`, `alr_fd`, `alr_rec`, `alr_chroma`, `alr_nbr`, `alr_se`, `alr_cabac` and `alr_nal`,
  each behind its own clock gate.
- Frames queued through the APB registers are fetched over AXI, coded as IDR pictures with
  Intra 8x8 and Intra 16x16 luma and all four chroma modes, and written as an Annex B stream
  into the ring. The stream equals the reference model's bit for bit, and ffmpeg decodes it to
  the model's reconstruction byte for byte with deblocking disabled.
- Coarse decision by SAD with four ranked candidates per 8x8 block, fine decision by SATD with
  lambda-weighted mode bits, in the first build's sequential order.
- A syntax-element unit that produces four regular bins per cycle with bypass bins on their own
  channel, and a one-bin-per-cycle arithmetic coder behind the final two-channel interface.
- SPS, PPS and slice headers, frame cropping, slices of any size, emulation prevention across
  the header boundary, `cabac_zero_word` padding, and a ring writer with bursts that never cross
  4 KB or the ring end.
- A four-entry job queue whose entries stay allocated until their report is acknowledged, push
  validation, abort, bus-error handling, W1C interrupt status and per-unit clock forcing.
- A C reference model (`dv/model`) written from the encoding rules, with an exhaustive-search
  mode for coding-efficiency comparisons.

## Building and testing

The test command, which `.ci/run` also runs after installing ffmpeg and NumPy from Debian:

    $ make lint elab test formal mutants

| Target | What it runs |
| --- | --- |
| `make lint` | Verilator `-Wall` and slang on every unit's file list and on `alr_top`, for each listed build |
| `make elab` | Yosys reads each unit and the top and fails on a latch, a combinational loop, an undriven or a multiply driven net |
| `make test` | the reference model's acceptance against ffmpeg, every unit testbench under `dv/unit` and the top-level tests under `dv/top`, self-checking on fixed seeds |
| `make formal` | every SymbiYosys job under `dv/formal` |
| `make mutants` | every row of `dv/mutants/table.tsv`, a deliberate one-line fault applied to a copy of the tree and run against its test |
| `make coverage` | every test with line, branch and user coverage, merged over `rtl/` (not yet in CI) |
| `make synth SYN_UNIT=<unit>` | synthesis of one block on ASAP7 and OpenSTA at the slow corner (outside CI) |

Verilator 5.052, slang, Yosys with read_slang, SymbiYosys, the OpenROAD flow scripts, gcc,
ffmpeg and NumPy are used. Tests listed in `dv/known_failures.txt` still run, and their failure
is reported without failing the run.

## Measured results

| Figure | Target | Measured | Measured by |
| --- | --- | --- |
| RTL stream against the model, top-level cases | bit exact | bit exact on every case | `make test` (`top.basic`, `top.narrow`, `top.errors`, `top.perf`) |
| Model stream decoded by ffmpeg, 320 runs | byte exact, deblocking off | byte exact | `make test` (`model_ffmpeg.default`) |
| Pixel-pipeline cycles per macroblock, average | at most 64 | 108.0 | `make test` (`top.perf`) |
| Pixel-pipeline cycles per macroblock, maximum | at most 96 | 158 | `make test` (`top.perf`) |
| CABAC bins per cycle at QP 22 | at least 3 | 0.96 | `make test` (`top.perf`) |
| Four-bin range coder alone at QP 22, regular and terminate bins per coding cycle | (3 overall) | 3.40 | `make test` (`cabac_hpc.qp22`) |
| Four-bin range coder alone at QP 22, all bins per cycle with bypass alongside | at least 3 | 4.04 | `make test` (`cabac_hpc.qp22`) |
| Regular bins per cycle out of `alr_se`, QP 22 noise | at least 4 | 3.999 | `make test` (`se.default`) |
| `alr_cd` cycles per macroblock | at most 40 | 32 | `make test` (`cd.default`) |
| `alr_chroma` cycles per macroblock | at most 48 | 31 average, 38 maximum | `make test` (`chroma.default`) |
| Enable duty at QP 37, `alr_cd` / `alr_fd` / `alr_rec` / `alr_cabac` | at most 70% | 100% / 24.5% / 25.7% / 92.4% | `make test` (`top.perf`) |
| Bits against the exhaustive search, QP 12 to 51 | at most 3% more | 0.7% to 4.8% more | `make test` (`model_ffmpeg.default`) |
| PSNR against the exhaustive search, QP 12 to 51 | at most 0.1 dB lower | up to 0.69 dB lower | `make test` (`model_ffmpeg.default`) |

Worst setup slack at the slow corner (WC) against the 1.876 ns period, after synthesis and
before placement (`doc/timing.rst`). A unit alone is timed with 30% of the period as the delay
on each of its ports. Hold is not meaningful before the clock tree is built.

| Block | Worst setup slack | Measured by |
| --- | --- | --- |
| `alr_top`, whole design, 1,456,528 cells, 100 macros | -74.5 ps (175 endpoints in `alr_rec`) | `make synth` |
| `alr_rec` inside `alr_top` | -74.5 ps | `make synth` |
| `alr_chroma` inside `alr_top` | +128.3 ps | `make synth` |
| `alr_se` inside `alr_top` | +228.6 ps | `make synth` |
| `alr_regs` | +480.5 ps | `make synth SYN_UNIT=regs` |
| `alr_fetch` | +93.5 ps | `make synth SYN_UNIT=fetch` |
| `alr_cd` | +542.8 ps | `make synth SYN_UNIT=cd` |
| `alr_rc` | +592.2 ps | `make synth SYN_UNIT=rc` |
| `alr_fd` | +342.5 ps | `make synth SYN_UNIT=fd` |
| `alr_rec` | not measured on this tree | `make synth SYN_UNIT=rec` |
| `alr_chroma` | +144.7 ps | `make synth SYN_UNIT=chroma` |
| `alr_nbr` | +287.2 ps | `make synth SYN_UNIT=nbr` |
| `alr_se` | +198.5 ps | `make synth SYN_UNIT=se` |
| `alr_cabac` | +339.2 ps | `make synth SYN_UNIT=cabac` |
| `alr_cabac_hpc` | +64.9 ps | the same flow on `rtl/cabac/hpc.f` |
| `alr_nal` | +454.0 ps | `make synth SYN_UNIT=nal` |

## Known issues

Each line is a feature not yet built, a missed target or a failing test, with its reason.

- The pixel pipeline averages 108 cycles per macroblock (target 64, maximum 96) because the
  interlaced, restarting decision is not built yet and the first build decides sequentially.
- The arithmetic coder in `alr_cabac` codes one bin per cycle (0.96 bins per cycle measured,
  target 3). The four-bin hybrid range coder (`alr_cabac_hpc`, stages 1 and 2) is built, timed
  and proved on its own, but it is not connected to `alr_cabac`, and stage 3 (the bypass merge
  and low update at four regular and eight bypass bins a cycle) is not built. Its throughput
  figure uses a testbench stand-in for stage 3.
- The enable duty of `alr_cd` (100%) and `alr_cabac` (92.4%) at QP 37 is above 70%. Both units
  keep their clocks while they hold output that downstream has not taken.
- Rate control (frame target, row QP, activity QP) and the hard byte cap are not built. A
  nonzero BYTE_CAP is refused at push, and every macroblock uses the job's QP, so a nonzero
  `mb_qp_delta` is never coded.
- Coding efficiency misses its target against the exhaustive search: 0.51 dB at QP 27,
  0.69 dB at QP 37, and 4.8% more bits with 0.41 dB at QP 51.
- The High-profile limit of 3,200 bits per macroblock is not enforced (design review case 13).
- The slice count is not checked against the level's limit on slices per picture, so a small
  slice size on a large frame can break the level the SPS names.
- `alr_se` sizes its top-row syntax RAM for 7680 pixels in every build.
- The bypass split's bin order has no proof yet, because stage 3 is not built. The 12-bin miter
  of the four-bin coder against the one-bin coder runs as a cover to depth 16 and in simulation.
  The equivalence itself is proved without a bound on its two halves (stage 1 with the context
  memory, and stage 2) on a core of 8 contexts. A bounded check of the whole miter reached only
  step 7 in 15 minutes.
- The mutant table has 19 of its 30 rows on control lines by the drawing script's classifier,
  more than the half asked for.
- `alr_rec` missed the slow corner by 563 ps in a run on an earlier state of the loop, and is
  not yet fixed in the RTL.
- The full design has not been synthesized as one block, and `make pnr`, the gate-level
  simulation of the netlist and line and branch coverage have not been run.
- `top.targets` fails: it enforces the targets above that the first build misses.
