# Alruba-AVC

Alruba-AVC is an H.264/AVC High-profile intra-only encoder IP in SystemVerilog. It reads NV12
frames from memory over AXI4, codes 4:2:0 8-bit video up to 7680x4320 at 60 frames per second for
frames of at most 146 bins per macroblock on average (see Measured results), on one 533 MHz
clock on ASAP7, and writes an Annex B byte stream into a ring buffer over AXI4. Frames with more
bins are coded at the pace of the arithmetic coder and arrive later. The host drives it through
APB4 registers and one level interrupt. Its decision and entropy-coding algorithms follow the
4320p60 H.264/AVC intra-frame encoder chip paper (sections II and III):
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
  each behind its own clock gate, whose enable is high only in cycles in which the unit has work.
- Frames queued through the APB registers are fetched over AXI, coded as IDR pictures with
  Intra 8x8 and Intra 16x16 luma and all four chroma modes, and written as an Annex B stream
  into the ring. The stream equals the reference model's bit for bit, and ffmpeg decodes it to
  the model's reconstruction byte for byte with deblocking disabled.
- Coarse decision by SAD with a block-size rule that weighs Intra 16x16 against the sum of the
  8x8 costs, and four ranked candidates per 8x8 block.
- The interlaced luma loop: the 8x8 blocks of two open macroblocks are issued by readiness, and
  fine decision by SATD with lambda-weighted mode bits runs beside reconstruction.
  Reconstruction is probability based. Candidate 0 enters it as soon as it is predicted, and a
  later candidate only when its cost is strictly lower than every earlier one, which restarts
  the block on it in the cycle after that cost. An Intra 16x16 macroblock commits its right
  column first.
- A syntax-element unit that produces four regular bins per cycle with bypass bins on their own
  channel, and the four-bin arithmetic coder: pre-normalized LPS ranges, hybrid path coverage,
  the bypass channel merged back before the low update, carries through outstanding bits, and
  the exact bit count of every macroblock for rate control.
- The High-profile limit of 3,200 bits per macroblock. A macroblock that passes it is withdrawn
  by the coder, whose state is saved at the macroblock's first bin group without draining the
  range coder, and is sent again as I_PCM of its reconstruction. `alr_se` waits for the verdict
  of every macroblock that could be withdrawn, so a macroblock sent on without its verdict is
  never aborted.
- Fixed-QP and target-bits rate control: a row QP from a buffer model on the exact bits through
  row r-2, an activity-adaptive offset per macroblock, clamps to the job's QP range, and
  `mb_qp_delta` with QP prediction across macroblocks and slices.
- The hard byte cap: a count of the stream bytes at the end of every macroblock, including
  headers and emulation prevention, from `alr_nal` to `alr_rc`, a decision 16 macroblocks later
  that codes the rest of the frame in a reduced form (QP 51, Intra 16x16 DC, no residual) once
  a proven reserve would no longer fit, a push floor, and the report status FRAME_CAP_REACHED.
- SPS, PPS and slice headers, frame cropping, slices of any size, emulation prevention across
  the header boundary, `cabac_zero_word` padding, and a ring writer with bursts that never cross
  4 KB or the ring end.
- An AXI write manager with at most 4 bursts waiting for their responses, whose write data
  never waits for AWREADY, so it serves a subordinate that takes an address only after its
  first beat. Register updates that meet a bus access on the same edge have the outcome that
  `doc/interface.rst` gives, checked at the top level.
- A four-entry job queue whose entries stay allocated until their report is acknowledged, push
  validation (including the level's limit on slices per picture), abort, bus-error handling,
  W1C interrupt status and per-unit clock forcing.
- A C reference model (`dv/model`) written from the encoding rules, with rate control, a QP-file
  mode and an exhaustive-search mode for coding-efficiency comparisons.

## Building and testing

The test command, which `.ci/run` also runs after installing ffmpeg, NumPy and ccache from Debian:

    $ make lint elab test formal mutants

| Target | What it runs |
| --- | --- |
| `make lint` | Verilator `-Wall` and slang on every unit's file list and on `alr_top`, for each listed build, `JOBS` side by side |
| `make elab` | Yosys reads each unit and the top and fails on a latch, a combinational loop, an undriven or a multiply driven net, `JOBS` side by side |
| `make test` | the reference model's acceptance against ffmpeg, every unit testbench under `dv/unit` and the top-level tests under `dv/top`, self-checking on fixed seeds. Every testbench build starts before the second variant of any build, at most `JOBS / 2` builds and three quarters of `JOBS` variants at once |
| `make formal` | every SymbiYosys job under `dv/formal`, half as many side by side as the machine has cores (`FORMAL_JOBS`) |
| `make mutants` | every row of `dv/mutants/table.tsv`, a deliberate one-line fault applied to a copy of the tree and run against its test |
| `make coverage` | every test with line, branch and user coverage, merged over `rtl/`, per unit (outside CI, 24 min at `JOBS=4`) |
| `make synth SYN_UNIT=<unit>` | synthesis of one block on ASAP7 and OpenSTA at the slow corner (outside CI) |
| `make gls` | the synthesized netlists of eleven units in Icarus from X through reset, against their unit tests (outside CI) |
| `make pnr PNR_UNIT=<unit>` | placement and routing of one block with the stock OpenROAD flow at the WC and BC corners (outside CI) |

Verilator 5.052, slang, Yosys with read_slang, SymbiYosys, the OpenROAD flow scripts, gcc, ccache,
ffmpeg and NumPy are used. Tests listed in `dv/known_failures.txt` still run. A failure of a
listed test is reported without failing the run, except for a test listed with its missed
targets and their figures (`top.targets`). That test fails the run unless exactly those targets
are missed, none is further from its limit than its listed figure, and its log shows no other
failure.

## Measured results

| Figure | Target | Measured | Measured by |
| --- | --- | --- | --- |
| RTL stream against the model, top-level cases | bit exact | bit exact on every case | `make test` (`top.basic`, `top.narrow`, `top.errors`, `top.loop`, `top.entropy`, `top.slow`, `top.rate`, `top.perf`, `top.coder`, `top.qp`, `top.rate_accuracy`, `top.cap`, `top.mblimit`, `top.mblimit_events`, `top.mblimit_cap`, `top.width_3840`, `top.outstanding_5`, `top.collide`, `top.write_hold`, `top.write_order`, `top.write_stall`, `top.stop_points`, `top.narrow_rate`, `top.reset_transfer`, `top.abort_errors`, `top.idr_abort` and the `_1920` builds of the last four) |
| Bits of every macroblock of the RTL, against the model and the limit | equal, at most 3,200 | equal in every top-level case, at most 3,097 on noise at QP 0 to 22 | `make test` (`top.mblimit` and every other top-level variant) |
| Model stream decoded by ffmpeg, 320 runs | byte exact, deblocking off | byte exact | `make test` (`model_ffmpeg.default`) |
| Rate-controlled model streams decoded by ffmpeg | byte exact, deblocking off | byte exact | `make test` (`model_ffmpeg.target`) |
| Capped frames, bytes in the ring against BYTE_CAP | never above | never above, in every capped case | `make test` (`top.cap`, `model_ffmpeg.cap`) |
| Bits of a macroblock in the model's stream | at most 3,200 | at most 3,200, noise at QP 0 to 22 sent as I_PCM where needed | `make test` (`model_ffmpeg.pcm`) |
| Bits of a macroblock against its weight 2R + B | at most 3,200 when the weight is at most 1,600 | at most the weight plus 1,344 | `make bound` |
| Final bits of a macroblock sent on without its verdict, from its run and its own bits | at most 16,000 | at most 15,744 | `make bound` |
| Push floor of a 176x144 job in one slice, and the frame at that cap | (stated, no target) | 13,663 bytes, 83 of 99 macroblocks reduced, 1,684 bytes written | `make test` (`top.cap`) |
| Pixel-pipeline cycles per macroblock, average over the throughput list | at most 64 | 38.8 | `make test` (`top.perf`) |
| Pixel-pipeline cycles per macroblock, maximum over the throughput list | at most 96 | 106 (missed) | `make test` (`top.perf`) |
| Pixel-pipeline cycles per macroblock, frames alternating Intra 16x16 and Intra 8x8 | at most 64 | 54.1 | `make test` (`top.perf`) |
| Round trip of a block whose fourth candidate wins after three restarts | at most 24 | 21 | `make test` (`loop.schedule`) |
| CABAC bins per cycle at QP 22 | at least 3 | 3.69 | `make test` (`top.perf`) |
| End-to-end cycles per macroblock over the throughput list, from the frame interval at the ports | (stated, no target, 68.5 at 4320p60 and 533 MHz) | 182.1 on average, with 525.1 bins per macroblock, and 36 of the 80 frames above 64. The coder sets the pace above about 146 bins per macroblock (68.5 cycles at 2.14 bins per cycle, the lowest rate of a frame bound by entropy coding, `rgbtestsrc_37`) | `make test` (`top.perf`) |
| Regular bins per cycle out of `alr_se`, QP 22 noise | at least 4 | 3.980 | `make test` (`se.default`) |
| `alr_cd` cycles per macroblock | at most 40 | 32 | `make test` (`cd.default`) |
| `alr_chroma` cycles per macroblock | at most 48 | 31 average, 38 maximum | `make test` (`chroma.default`) |
| Enable duty at QP 37, `alr_cd` / `alr_fd` / `alr_rec` / `alr_cabac` | at most 70% | 34.5% / 29.7% / 33.5% / 75.5% (`alr_cabac` missed) | `make test` (`top.perf`) |
| Enabled cycles per macroblock at QP 37, `alr_fd` / `alr_rec` | at most 44 | 32.6 / 37.0 | `make test` (`top.perf`) |
| Bits and PSNR Y against the exhaustive search, QP 12 | at most 3% more, at most 0.1 dB lower | 0.18% fewer, 0.137 dB higher | `make test` (`model_ffmpeg.efficiency`) |
| Bits and PSNR Y against the exhaustive search, QP 22 | at most 3% more, at most 0.1 dB lower | 0.18% fewer, 0.057 dB higher | `make test` (`model_ffmpeg.efficiency`) |
| Bits and PSNR Y against the exhaustive search, QP 27 | at most 3% more, at most 0.1 dB lower | 0.56% fewer, 0.086 dB higher | `make test` (`model_ffmpeg.efficiency`) |
| Bits and PSNR Y against the exhaustive search, QP 37 | at most 3% more, at most 0.1 dB lower | 0.82% more, 0.112 dB higher | `make test` (`model_ffmpeg.efficiency`) |
| Bits and PSNR Y against the exhaustive search, QP 51 | at most 3% more, at most 0.1 dB lower | 1.36% more, 0.067 dB lower | `make test` (`model_ffmpeg.efficiency`) |
| Rate control, frame bits against the target on steady content of even texture | (stated, no target) | within 14% | `make test` (`model_ffmpeg.target`) |
| Rate control, RTL frame bits against the target on every content of the target cases | (stated, no target) | 0.87 to 2.99 times | `make test` (`top.rate_accuracy`) |
| Mutant rows, deliberate one-line test bugs, killed or proved equivalent | every row, at most two waived | 73 killed, 8 proved equivalent, 1 waived (row 46) of 82 | `make mutants` |
| Line and branch coverage per unit, over all 76 variants that compile RTL | at least 90% each | lowest 99.6% lines (`alr_chroma`), 98.1% branches (`alr_chroma`); 173 of 192 cover bins hit, the other 19 listed with their reasons | `make coverage` (run of 2026-12-22 at `9a8f000`, see `doc/verification.rst`) |

The throughput list is named in `doc/verification.rst`: 16 contents at 256x32, each coded at
QP 12, 22, 27, 37 and 51.

Worst setup slack at the slow corner (WC) against the 1.876 ns period, after synthesis and
before placement (`doc/timing.rst`). A unit alone is timed with 30% of the period as the delay
on each of its ports. Hold is not meaningful before the clock tree is built. The whole-design
row predates the read pointer move register of `alr_regs`, on which `alr_nal` now wakes, and the
unit rows name the state of the RTL they were taken on.

| Block | Worst setup slack | Measured by |
| --- | --- | --- |
| `alr_top` at MAX_WIDTH 7680 and READ_OUTSTANDING 8, whole design, 1,775,496 cells, 108 macros | +78.0 ps, in `alr_rec` | `make synth` |
| `alr_regs`, idle flags registered before STATUS.BUSY, read pointer move registered, 19,126 cells | +298.7 ps | `make synth SYN_UNIT=regs` |
| `alr_fetch`, no input path to `o_busy` through the arbiter, 39,506 cells | +77.4 ps | `make synth SYN_UNIT=fetch` |
| `alr_cd`, 84,913 cells | +329.2 ps | `make synth SYN_UNIT=cd` |
| `alr_rc` | +47.1 ps | `make synth SYN_UNIT=rc` |
| `alr_fd`, restarting loop with c = 4, 166,870 cells | +169.4 ps | `make synth SYN_UNIT=fd` |
| `alr_rec`, seven-stage pipeline with r = 8, 530,649 cells | +73.5 ps | `make synth SYN_UNIT=rec` |
| `alr_chroma` | +77.0 ps | `make synth SYN_UNIT=chroma` |
| `alr_nbr` | +287.2 ps | `make synth SYN_UNIT=nbr` |
| `alr_se`, with the run-long wait, 518,037 cells | +147.4 ps | `make synth SYN_UNIT=se` |
| `alr_cabac`, front with its head register, 151,511 cells | +40.7 ps | `make synth SYN_UNIT=cabac` |
| `alr_nal`, waking on the registered read pointer move, 31,928 cells | +206.5 ps, `i_out_item` to `o_busy` | `make synth SYN_UNIT=nal` |

Layout with `make pnr` at the slow (WC) and fast (BC) corners, with every net routed and no
router DRC violation in the passing rows (`doc/timing.rst`, Layout). Units of up to 40,000 cells
are laid out whole and `alr_fetch` at MAX_WIDTH 1920. The larger units are laid out as their
parts, each a module of the unit named without `alr_` (`PNR_UNIT=cd_engine` for `alr_cd_engine`),
with the context store of `alr_cabac_hpc` at 128 of its 460 contexts. Slacks are worst setup and
hold, with the total and the failing endpoints where negative, and power is OpenSTA's at WC for
information. `make pnr` does not pass (see known issues).

| Block | Cells placed | WC setup / hold (ps) | BC setup / hold (ps) | Power | Result |
| --- | --- | --- | --- | --- | --- |
| `alr_rc` | 23,151 | +25.9 / +46.9 | +402.4 / +8.8 | 5.02 mW | pass |
| `alr_nbr` | 6,016 | +61.8 / +93.8 | +400.7 / +3.7 | 10.00 mW | pass |
| `alr_regs`, before `o_ring_rdptr_moved` | 20,392 | +74.2 / +53.7 | +500.4 / +10.8 | 2.34 mW | pass |
| `alr_nal` | 29,888 | +83.8 / +40.9 | +424.0 / +8.3 | 5.51 mW | pass |
| `alr_cabac_hpc_window` | 12,664 | +35.7 / +44.2 | +496.0 / +10.9 | 6.18 mW | pass |
| `alr_cabac_emit` | 4,249 | +31.0 / +39.0 | +706.5 / +7.3 | 0.60 mW | pass |
| `alr_cabac_front` | 3,119 | +211.7 / +54.3 | +482.8 / +11.4 | 0.48 mW | pass |
| `alr_cabac_hold` | 7,198 | +323.5 / +34.1 | +550.0 / -6.7 / -9.0 (2) | 15.10 mW | fail |
| `alr_cabac_hpc_range` | 5,253 | +32.6 / +44.0 | +608.4 / +9.8 | 1.89 mW | pass |
| `alr_cabac_low` | 9,546 | -38.0 / -1400.7 (76) / +45.0 | +662.3 / +9.8 | 4.75 mW | fail |
| `alr_cabac_merge` | 3,053 | -368.0 / -997.5 (23) / +36.8 | +211.4 / +8.6 | 0.41 mW | fail |
| `alr_cabac_pack` | 2,826 | -198.1 / -10772.1 (85) / +39.7 | +291.6 / +8.6 | 0.15 mW | fail |
| `alr_cd_blkprep` | 15,563 | +200.2 / +64.1 | +577.0 / +11.6 | 7.47 mW | pass |
| `alr_cd_decide` | 3,013 | +490.7 / +36.2 | +649.4 / +6.4 | 0.93 mW | pass |
| `alr_cd_mbprep` | 9,286 | +461.4 / +56.3 | +599.3 / +9.5 | 3.30 mW | pass |
| `alr_cd_rank` | 2,973 | +702.2 / +41.5 | +995.6 / +8.3 | 0.50 mW | pass |
| `alr_chroma_dc` | 10,712 | +76.6 / +41.4 | +676.5 / +6.5 | 4.20 mW | pass |
| `alr_chroma_fill` | 12,556 | +301.6 / +45.1 | +529.3 / +9.2 | 2.61 mW | pass |
| `alr_chroma_out` | 13,661 | +417.2 / +42.6 | +573.2 / +10.7 | 1.89 mW | pass |
| `alr_chroma_pred` | 7,693 | +187.6 / +48.3 | +778.7 / +9.7 | 3.56 mW | pass |
| `alr_chroma_transform` | 9,317 | +522.7 / +60.0 | +931.3 / +9.7 | 8.08 mW | pass |
| `alr_fd_pred8` | 7,496 | +31.6 / +53.2 | +341.4 / +9.7 | 1.09 mW | pass |
| `alr_fd_ref` | 8,054 | +316.8 / +52.8 | +843.2 / +10.8 | 6.23 mW | pass |
| `alr_fd_sched` | 1,461 | +106.0 / +43.1 | +434.9 / +9.1 | 0.24 mW | pass |
| `alr_se_read` | 15,645 | -48.4 / -756.7 (23) / +31.5 | +479.2 / -1.1 / -1.3 (2) | 7.41 mW | fail |
| `alr_se_seq` | 2,295 | +315.1 / +39.9 | +643.4 / +9.1 | 0.49 mW | pass |

The parts past 40,000 cells (the five of `alr_rec`, `alr_se_coef_buf`, `alr_se_prep` and
`alr_chroma_quant`), the own logic of `alr_fd`, `alr_chroma`, `alr_rec`, `alr_se`, `alr_cabac` and
`alr_top`, and the parts listed in `doc/timing.rst` (Not laid out) have no layout.

## Known issues

Each line is a feature not yet built, a missed target, a failing test or a known weakness, with
its reason.

- The pixel pipeline misses its maximum over the throughput list after two attempts: 106
  cycles against 96 (`diagonal_51`, macroblock 16, the only macroblock above 96). It follows a
  loop that ran empty and is counted from its transfer into `alr_fd`, so its source and
  top-line loads and four round trips in series, each won by a later candidate, fall inside its
  time. The second attempt opens a macroblock as soon as it is taken and starts blocks 0 and 1
  once source rows 0 to 7 and the top line are in, which brought the figure down from 116. The
  average (38.8) and the alternating frames (54.1) are met.
- An Intra 8x8 block set up while `alr_rec` holds its input for an Intra 16x16 macroblock can
  commit a later candidate without candidate 0 ever entering `alr_rec`, as the run rule allows
  (2 blocks in `loop.schedule`). Rank 2 and rank 3 after one run are reachable but no test hits
  them, and they are listed as such in the coverage exclusions. A run already in the transfer
  register is still sent when a cheaper candidate is known by the time the port frees, so
  `alr_rec` then works on a result that can never commit.
- In `loop.schedule` the setup cycle of a block is taken as its first run minus a = 5, not
  observed, and the check that k.0 is issued before (k-1).3 commits compares the first run of
  k.0 with the commit report. The run monitor that checks every run against the model's costs
  runs only in `loop.schedule`.
- The completion bound of an opened macroblock is proved by induction (`fd_sched_age`) as 770
  cycles from its open, for any width including one and two macroblocks, in the harness's model
  of `alr_rec` (a commit within 2 to 4 cycles of its turn) and not with the unit's own latencies.
  The loop test checks the same bound against the real `alr_rec` (171 cycles at most seen). The
  tighter 324-cycle figure, counted from the oldest open macroblock with its source stored, is
  argued from the per-block bounds and not proved. The per-block bounds are checked to depth 52
  in `make formal`. Their induction step of depth 44 passed outside it, and the job with its own
  base case (`open/fd_sched_bound_induct.sby`) was not run to the end.
- The enable duty of `alr_cabac` at QP 37 is 75.5% (target 70%). Stage 3 runs in every cycle in
  which it holds work, so a macroblock that arrives alone keeps the clock on from its first
  transfer until its mark leaves (11 or 12 cycles on `flat128_37`, see `doc/entropy.rst`,
  Throughput). Nine of the 16 frames at QP 37 are bound by entropy coding, and almost every
  clocked cycle of the coder takes a transfer from `alr_se` or moves work through the stages, so
  gating idle cycles cannot reach 70%. Batching the transfers of `alr_se` moved the duty by less
  than one point and was not kept.
- `alr_se` sends 3.980 regular bins per cycle on noise at QP 22 (`se.default`), below the 4 of
  its plan, because it waits for the coder's verdict after every macroblock that could be
  withdrawn.
- The 12-bin miter of the four-bin coder against the one-bin coder is not met, so the first
  proof of the requirements is unmet (`doc/verification.rst`, Coder miter, Composition for 12
  bins). Parts a and b and the order and content of part c are proved by induction in `make
  formal`, as are progress through the merge (`cabac_merge` `progress`) and through a 16-word
  hold for every 12-bin slice, including packer steps on long descriptors (`cabac_join`
  `hold_facts` and `hold_rank`, 308 cycles). The progress bounds (93 cycles to the merge, 33 to
  the packer, 308 to the output) hold for at most 4 stall cycles of the stand-ins of the merge
  and packer, which the real stages exceed, so that the whole coder ends every slice is argued,
  not proved. The tighter bound of 34 cycles to the merge (`open/cabac_join` `front_bound`) is
  undecided. Aborts and I_PCM samples, which a 12-bin slice never has, are left out of part b,
  and the context initialization is covered by simulation only. The stand-in of the low update
  in `cabac_join` keeps two fixed stages and never passes a segment without addends on from the
  reduce stage, so the join proof does not cover that path. `cabac_low` proves it against the
  segment's addends, and the unit's assertions compare it with the bin-serial update in every
  simulation. A Verilator run of the miter
  harness on 4,000 random slices (`cabac_miter.default`) matches. `cabac_join` took 4 min 52 s
  of wall time with two solver processes at a load average of 3 to 5, of which `hold_rank` took
  290 s.
- The output hold of `alr_cabac` fills all 2,048 words only when an outstanding run of thousands
  of bits becomes final. `cabac.hold_full` reaches that state with every word committed and with
  255 words not committed, then resumes the output bit exact. On a copy with the hold pointers
  from before their fix it stops at the watchdog. At the top level the hold's side FIFO of four
  entries limits it to about five macroblocks, and no content builds such a run, so it filled
  to at most 1,187 words (`top.write_hold`, 1,041 in `top.write_stall`).
- A macroblock withdrawn after a long outstanding run with bytes already out (design review
  case 20) is tested in the coder unit test only (slices 8 and 9 of `dv/unit/cabac`). No
  top-level content is known to build a run of thousands of outstanding bits.
- The I_PCM form of a withdrawn macroblock is committed towards the output hold as soon as the
  held data is dropped. No test fails without this, because the longest run tested (about
  17,500 bits) still fits the 2,048-word hold.
- The syntax reference of the `alr_se` unit test codes every macroblock as decided, so the six
  frames of `se.default` in which the model converts a macroblock to I_PCM are not compared
  with the model's bin trace. The unit's conversions are checked against the test's own
  reference, and the top-level cases compare them with the model.
- The byte cap is conservative. The reserve covers 16 macroblocks at 3,200 bits and every later
  one at 64 bits, each with 3/2 for emulation prevention, so the floor of a 176x144 job is
  13,663 bytes although the frame coded in full takes 4,374 bytes, and at that cap 83 of its
  99 macroblocks are reduced (`top.cap`).
- The buffer model of rate control steers towards the target but does not bound a frame.
  Content whose detail sits in a few rows missed by up to 2.6 times the target
  (`model_ffmpeg.target`), and the RTL frames of `top.rate_accuracy` came within 0.87 to 2.99
  times their target.
- The push check of slices per picture assumes the shortest picture interval that the level
  allows for the frame size, so a host that sends frames more slowly is refused slice counts
  that the level would allow. Its MaxMBPS and SliceRate values agree with the level table of
  x264 (`regs_levels.default`) but have not been compared with the text of the standard itself.
- The coding-efficiency targets are met over all 32 cases of the model's case file. On the
  `check` half alone, on which the block-size constants were not fitted, the loss at QP 51 is
  0.213 dB, above 0.1 dB (reference model, Coding efficiency).
- Under the current block-size rule the longest run of Intra 8x8 blocks won by their fourth
  candidate found in the generated content, with the frame ending in Intra 8x8, is three blocks,
  so `top.basic` (job `fourth`) requires a run of three.
- A frame in which every Intra 8x8 macroblock has a coded block pattern of 0 after a QP change
  exists only one macroblock wide (`top.qp`). In wider frames the first macroblock row always
  carries residual, because it has no top neighbour.
- At MAX_WIDTH 3840 with READ_OUTSTANDING 3 (`top.width_3840`) a frame 3840 pixels wide is
  limited by the source reads, at 114 to 121 cycles per macroblock with the latency of the
  test's AXI memory, because three bursts in flight cannot cover it. The default build reads
  with eight.
- `make pnr` does not pass. The layouts of `alr_nal` (waking on the registered read pointer
  move, so that no path runs from `i_ring_rdptr` to `o_busy`), of the bin window of
  `alr_cabac_hpc` (repaired with a 20 ps setup margin), of `alr_rc`, `alr_nbr` and of the parts
  marked pass in the layout table meet every check, but these blocks fail or have no layout
  (`doc/timing.rst`, Layout):
  - `alr_cabac_merge` misses WC setup by 368.0 ps from `i_coded` to `o_coded_pop`, a path between
    registers inside `alr_cabac` that the part boundary turns into a port to port path.
  - `alr_cabac_pack` misses WC setup by 198.1 ps from `i_desc` to `o_out_item`, likewise a path
    between registers of `alr_cabac` cut by the part boundary.
  - `alr_cabac_low` misses WC setup by 38.0 ps from `i_seg` into its sum register, an input to
    register path not yet analysed.
  - `alr_cabac_hold` misses BC hold by 6.7 ps on two macro pins with the 10 ps hold
    margin. The 30 ps margin of the other macro blocks has not been tried on it.
  - `alr_se_read` misses WC setup by 48.4 ps from the read data of its top line macro to
    `o_item`, and BC hold by 1.1 ps. It needs a register after the macro read, not yet made.
  - `alr_fetch` at MAX_WIDTH 1920 misses WC setup by 76.9 ps after global routing, from the read
    addresses through the row-buffer arbiter to `o_fd_rb_ready`, port to port. Its hold now meets
    on estimated wires. The path needs a request register ahead of the arbiter, an RTL change not
    made, and its detailed router was stopped to leave memory to the other layouts. The earlier
    settings met setup (+9.0 ps) but missed BC hold by 27.6 ps.
  - The present `alr_regs` (with `o_ring_rdptr_moved`) has not been laid out. Its layout table
    row is of the RTL before that register, and the whole-design `make synth` was last run on
    that RTL too.
  - The five parts of `alr_rec`, `alr_se_coef_buf`, `alr_se_prep` and `alr_chroma_quant` are past
    40,000 cells with no part or size parameter and above the memory of one layout on the build
    machine, and were not started. The own logic of `alr_fd`, `alr_chroma`, `alr_rec`, `alr_se`,
    `alr_cabac` and `alr_top` is in no block of the list and has never been laid out.
  - The other parts listed there were stopped in detailed routing when the machine ran short of
    memory, or not finished in the time available.
- `alr_fetch` asks for its clock while a queued beat waits for the row-buffer arbiter and while
  an active line has a free burst slot, so `o_busy` stays high after a read error until the
  abort.
- Gate-level simulation (`make gls`) passes for `alr_regs`, `alr_rc`, `alr_nbr`, `alr_fetch` at
  MAX_WIDTH 1920, `alr_nal`, `alr_cd`, `alr_cabac`, `alr_chroma`, `alr_fd`, `alr_se` and
  `alr_rec`. Each netlist, started from X, leaves reset with every control output known. The
  netlists of `alr_regs`, `alr_fetch` and `alr_cabac` are of the present RTL, and that of
  `alr_nal` of the RTL before the read pointer move register (the present `alr_nal` passes the
  first 40,000 cycles of its case). From X none of these four has a payload output unknown while
  its valid is high, and each also passes from random flop contents, `alr_nal` and `alr_fetch`
  over their whole cases. Replays cut short: `alr_cd` 10,000 of 47,458 cycles, `alr_se` 2,000 of
  127,915 and `alr_rec` 400 of 18,613 (whole cases would take about 80 min, 20 h and 2 h).
  `alr_chroma` and `alr_rec` pass only through the replays from random flop contents. Four data
  outputs of `alr_chroma` are unknown in 68 cycles with their valid high through comparator
  pessimism on the SAD of an unavailable plane mode. The four data outputs of `alr_rec` are
  unknown in 309 of 396 such cycles, from an X that starts in `alr_rec_fwd`, and the cell that
  lets it through was not traced. `alr_rec` loads the written tag of `o_done` from an entry
  without reset on every commit-only report, which only reports with `written` set are read for,
  so that word is not fully defined while its valid is high. `alr_top` was not simulated at gate
  level, so the top-level gate-level test of the requirements is not done. The Icarus compiler
  needs about 18 GB for the 1.77 million cells of the whole-design netlist (it stopped at
  16 GB), above the 12 GiB one job may take on the shared build machine.
- `.ci/run` may exceed its 45-minute limit. It took 53 min 6 s on a clean clone at commit
  `2808098` with an empty HOME and nothing else running on the eight-core build machine, against
  28 min 31 s at commit `8460212`. The jobs that the commits between them touch take the same
  process time at both commits, and `cabac_join` takes less (see `doc/verification.rst`, CI run),
  so no single job explains the difference. `make lint`, `make elab` and `make test` now run
  their jobs side by side (see the table above). The one run since, on a clean clone at commit
  `037aa7a` with an empty HOME, passed (96 tests, 24 formal jobs, 82 mutant rows) in 64 min 9 s
  while three to seven layouts ran beside it, so its time alone is not known.
- `make coverage` runs outside CI, because it took 24 min at `JOBS=4`, more than `.ci/run` has
  left under its limit. Its run of 2026-12-22 at commit
  `9a8f000` passed. Every variant that compiles RTL passed, or missed only its listed targets,
  and wrote its database, and every cover bin that no test hits is listed with its reason. The reachable holes
  (`alr_chroma_out` lines 82 and 85 to 87, whose reachability has not been worked out, and
  `alr_nal_hdr` line 262, reachable under ring back-pressure but hit by neither `nal` variant)
  are listed in `doc/verification.rst`. The arms of `alr_fd_ref` lines 48 to 53,
  `alr_cabac_emit` line 435, `alr_rc` line 76 and `alr_nal` line 186 are counted as hit only in
  lockstep cycles under reset or before the first setup, on random register contents, so no
  frame exercises them. Verilator 5.052 never counts a case item or an `if` arm whose only
  statement is `return`, and such lines are excluded as not measured. The exclusion of the
  `alr_cabac_emit` arm for a carry with no zero among the new bits rests on an arithmetic
  argument, not a proof.
- Mutant row 46 survives `cabac.stall` and is waived in `dv/mutants/waivers.txt`. Its extra
  loop passes read lanes that do not exist, which the language reads as X, and an `if` on X
  takes its else branch, so no simulation can catch it. No equivalence proof holds, because a
  synthesis tool may resolve the X to 1 and clear the path (one unproven bit, bit 3 of the
  path). Rows 3, 7, 19, 30, 38, 67, 71 and 73 are proved equivalent.
- Mutant row 31 shows that the flush and reset of `loop.default` do not catch valid bits of the
  inverse transform kept through them. Only `loop.schedule` catches it.
- A frame whose every macroblock passes the limit of 3,200 bits and is sent again as I_PCM
  (`uniform_12`, 32 macroblocks) takes 1,834.6 cycles per macroblock over its frame interval
  (`top.perf`, column e2e/mb). Each macroblock is coded in full, withdrawn and coded again as
  I_PCM, and `alr_se` waits for each verdict; this cause is taken from the design's rules and
  has not been traced cycle by cycle. The loop time of that frame (40.8) is within its target,
  but such a frame codes far below the 4320p60 rate.
- `top.targets` fails on the two missed targets above, which `dv/known_failures.txt` lists with
  their figures (`loop_max` at 106 and `duty_cabac_qp37` at 75.5%).
