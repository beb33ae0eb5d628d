# Hull-TDEC

Hull-TDEC is an IP repository with two blocks for the downlink of an LTE modem, written in SystemVerilog for IHP SG13G2 at 80 MHz. The turbo decoder (`htd_top`) is a radix-4 engine with up to sixteen SISOs and dynamic compression of its modulo-normalized state metrics. The HARQ soft-buffer manager (`htd_harq_top`) undoes the rate matching, combines retransmissions, keeps the combined soft values in a compressed store and sends each code block in the decoder's input format. Each block has its own APB4 port, streams, file list and specification, and the two connect directly, the HARQ block's output stream to the decoder's input stream.

## Turbo decoder

Firmware posts job descriptors over APB4, channel LLRs arrive on an AXI4-Stream input, and hard decisions leave on an AXI4-Stream output with one status word per block.

```
 APB4 --> htd_apb_regs --> htd_job_ctrl --> htd_ingest <-- AXI4-Stream LLRs (16 x 6 bit)
              |                 ^  abort       |   |
              |                 |  by tag      |   v
              |                 |              | htd_llr_buf  (16 banks x 256 x 96)
              |                 |    context   v   |
              |            htd_dec_core <----------+
              |            iteration control, QPP address generation,
              |            bank network, a-priori memory, hard-decision ring, CRC
              |                 |  schedule, LLRs        ^  extrinsics, decisions
              |                 v                        |
              |            htd_siso x 16 (radix-4 ACS, LLR unit, window and
              |            boundary memories behind compressor and restorer)
              |
              +-------- htd_out_pack --> AXI4-Stream words + status (32 bit)
```

### Decoder features

- Code blocks of every size K from 40 to 6144 for which one of the SISO counts P = 16, 8, 4, 2 and 1 gives an even segment length K/P of 32 to 384, with P the largest such count. These are all 188 sizes of the LTE interleaver table and 380 of the 764 multiples of 8 from 40 to 6144 (`test-top-table` posts each of them). A multiple of 8 whose largest fitting P leaves a segment over 384 (for example K = 6136, which splits only into four segments of 1534) is refused at post.
- QPP coefficients, iteration limit (1 to 8), extrinsic scale and CRC-24 polynomial from each descriptor. The engine holds no table of the standard's parameters.
- Scaled max-log-MAP with 10-bit modulo state metrics, sliding windows of 32 steps and boundary metrics carried over from the previous iteration.
- Dynamic state-metric compression (rotation, width evaluation, adaptive shift to 8 bits) in front of every window and boundary memory.
- CRC-24 early stop, and a CRC check of the delivered bits in the status word.
- Four-entry descriptor queue, per-stage job contexts, abort by job tag, framing checks with a first-beat marker.
- A descriptor with another K, SISO count or iteration limit takes effect at the next block boundary (`test-top-b2b`), 25 switch cycles after the previous block (`test-top-perf`). Register writes during a block change only the shadow descriptor (`test-top-shadow`, the proofs `regs-es1` and `regs-es0`).
- Build options `COMPRESS_EN` and `EARLY_STOP_EN`.

The interface is specified in `doc/interface.rst`, the microarchitecture is described in `doc/architecture.rst`, and the design review of both blocks is kept in `doc/design_review.rst`. The register map for software is `include/htd_regs.h`.

## HARQ soft-buffer manager

Firmware posts one descriptor per code block over APB4 (K, fillers F, E, N_cb, start column, mode, store enable, output shift, store region). Soft values arrive eight per beat on an AXI4-Stream input in the order of the rate-matching output, and each NEW or COMBINE job sends one block of sixteen LLRs per beat in the decoder's input format. Status words are read from a FIFO over APB.

```
 APB4 --> htd_harq_regs --> htd_harq_job --(contexts: prefill, accumulate, output, write-back)
             status FIFO       queue, tags, buffers, store hazard, abort by tag
                                  |              |                 |
 AXI4-Stream soft values          v              v                 v
 (8 x 6 bit) --> htd_harq_ingest --> htd_harq_wbuf <-- htd_harq_xfer <--> htd_harq_store
                 framing, walk      2 buffers x 3 sub-blocks   prefill and     (compressed groups,
                 (k0, NULL skip,    x 16 skewed banks          write-back,     2048x64 and 4096x8
                 wrap at N_cb)      (two-port macros)          compress and    macros)
                                         |                     restore
                                         v
                                    htd_harq_out --> AXI4-Stream LLRs (16 x 6 bit), decoder format
```

### HARQ features

- Rate dematching of TS 36.212 section 5.1.4.1 for every K from 40 to 6144 in steps of 8: position walk from the start column, NULL and filler skipping, wrap at N_cb, repetition when E exceeds the non-NULL positions.
- Modes NEW, COMBINE and DISCARD, combining with saturation at +/-127, output scaling by OUT_SHIFT with rounding, fillers sent as +31.
- A store of 1,830,192 soft values in groups of 16, compressed to a 4-bit sign and magnitude with a 3-bit group shift (68 macro bits a group), or uncompressed in the baseline build, and a prefill that waits for an overlapping write-back of an earlier job.
- Four-entry descriptor queue, per-stage job contexts, two working buffers, abort by tag in every stage, framing checks with a first-beat marker, descriptor checks with PSLVERR, an eight-entry status FIFO with interrupt.
- Build parameters `K_MAX`, `STORE_CAP`, `STORE_COMPRESS_EN`, `MANT_W` and `WBUF_N`.

The interface is specified in `doc/harq_interface.rst` and the microarchitecture is described in `doc/harq_architecture.rst`. The register map for software is `include/htd_harq_regs.h`.

## Building and testing

The test command is

```
make -j$(nproc) lint test elab
```

`make lint` runs Verilator `-Wall` and slang on the four decoder builds (`COMPRESS_EN` and `EARLY_STOP_EN` each 0 or 1) and the four HARQ builds (default, `STORE_COMPRESS_EN` = 0, `WBUF_N` = 3, `MANT_W` = 8). `make test` runs the unit and top-level tests of both blocks and ends with a line `N passed, N failed`. `make elab` has Yosys read each build and fails on any latch, combinational loop, undriven or multiply driven net. `.ci/run` installs the Debian packages it uses, checks that Verilator, slang, Yosys, SymbiYosys, Yices, Bitwuzla and Verible are on PATH and that `$PDK_ROOT` holds the IHP SG13G2 kit, runs this command, and then runs the sign-off checks `make coverage formal` and `make mutants`, all with as many jobs as `nproc` gives. The default top-level testbench of each block is built once with coverage and shared by all its tests, so `make coverage` takes the data of the passed test runs and builds nothing again. The longest tests and proofs start first. `make synth`, `make synth-harq`, `make pnr`, `make pnr-harq`, `make ber`, `make ber-quick` and `make ber-harq` run outside CI. A full `.ci/run` from a fresh clone with an empty HOME, restricted to two cores with `taskset -c 6,7` while other builds used the remaining six, passed in 86 minutes (26 for `make lint test elab`, 29 for `make coverage formal` and 31 for `make mutants`), inside the CI limit of 120 minutes. That run was of the revision before the latest test and documentation changes, whose only added run time is the output figures of `test-top-perf`. The latest revision passed a full `.ci/run` from a fresh clone with an empty HOME in 31 minutes on six cores (`taskset -c 0-5`) beside it, with 80 of 80 test targets, 47 of 47 proof tasks and 60 of 60 mutant rows. No run has been timed on eight idle cores.

The tools are Verilator 5.052, slang, Yosys 0.69 with its built-in slang front end, SymbiYosys with Yices, Verible, lcov, Icarus Verilog 13, the OpenROAD flow scripts and g++. The Verilator builds compile through ccache where it is installed, with the cache in `build/ccache`, so a clean build starts with an empty cache. The IHP SG13G2 kit is read from `$PDK_ROOT` and nothing of it is copied into the repository.

A reset of N cycles in either testbench holds `i_rst_n` low for exactly N sampled rising edges, N = 1 included, and the testbench counts the low edges of every reset and fails the test when the count or the first edge differs from the request. The reset tests of both blocks cut traffic with one-cycle and longer resets and post a descriptor in each of the first four cycles after reset.

Unit testbenches exist for the hardest units of the decoder (SISO, decode core, ingest, register file, packer, compressor). The top-level testbench of the decoder in `dv/tb` is class-based and constrained-random, with a scoreboard that checks every hard-decision bit and status field against the bit-exact C++ reference model in `dv/model`, called through DPI-C. The reference model and nearly all of the top-level tests were written from `doc/interface.rst` without reading the RTL. `test-top-p2` builds the testbench and the model at the array size of the layout and runs `top_gate` and `top_smoke` there. `doc/test_plan.rst` maps the features to the tests and lists the cover points, the proofs and the gate-level checks.

The HARQ block has unit testbenches for the position walk, the working buffers with the output former, and the group compressor. Its top-level testbench in `dv/harq_tb` is class-based and constrained-random, with a scoreboard that checks every output lane and status field against the bit-exact HARQ model in `dv/model/htd_harq_model.*`, and the store contents through later retransmissions. The model and the top-level tests were written from `doc/harq_interface.rst` without reading the RTL. A forward rate matcher (`dv/model/htd_harq_rm.*`), written apart from the model from TS 36.212, drives the round-trip and chain tests. Directed HARQ tests aim aborts at the cycles around the start of a write-back (`test-harq-writeback`), make status words of several jobs meet at the FIFO (`test-harq-order`), repeat values at the smallest accepted N_cb (`test-harq-repeat`) and return to one working-buffer word within two idle cycles (`test-harq-forward`). `test-harq-header` compiles `include/htd_harq_regs.h` and compares every offset, field position and width with `htd_harq_pkg` and the specification. `test-harq-chain` connects `htd_harq_top` to `htd_top` and checks both models bit for bit over retransmissions with rv 0, 2, 3 and 1 and over an abort in every HARQ stage.

## Measured results

The tables list the measured figures against the requirements' targets, with the make target that measured each. The first table belongs to the decoder (`htd_top`), the second to the HARQ soft-buffer manager (`htd_harq_top`).

### Decoder

| Figure | Measured | Target | Make target |
|---|---|---|---|
| Cycles per block, K = 6144, six iterations, back to back, no early stop | 2796 | at most 3276 | `make test` (`test-top-perf`) |
| Throughput at 80 MHz, same case | 175.8 Mb/s | at least 150 Mb/s | `make test` (`test-top-perf`) |
| Switch cycles at each block start of 6144, 1024, 6144 and 6144, 40 (CRC stop after one half-iteration), 48 and 6144, 40, 6144 | 25 | at most 40 | `make test` (`test-top-perf`) |
| Starved cycles in the same sequences | 0 | reported | `make test` (`test-top-perf`) |
| Output words per cycle, K = 6144, no backpressure | 1.00 | 1 | `make test` (`test-top-perf`) |
| Output cycles for the data and status words of one block, eleven K from 40 to 6112, no backpressure, with N the windows of the block | N + 1 where L is a multiple of 32, N + 1 or N + 2 otherwise, 2 idle cycles between blocks | N + 1, at most N + 2, 2 | `make test` (`test-top-perf`) |
| K = 6144 load time with decode reads taking two of every eight cycles | 1541 cycles | at most 1600 | `make test` (`test-ingest`) |
| State-metric memory bits, compressed / uncompressed build | 40,832 / 56,320 = 72.5 % | at most 78 % | `make test` (`test-sm-bits`) |
| 1 % FER point, K = 6144, six iterations, compressed build | 0.842 dB | | `make ber` |
| 1 % FER point, uncompressed build | 0.842 dB (compressed is 0.000 dB away) | within 0.1 dB | `make ber` |
| 1 % FER point, floating-point max-log-MAP | 0.655 dB (compressed is 0.187 dB away) | within 0.3 dB | `make ber` |
| Line and branch coverage of `rtl/` (default build), from `verilator_coverage` and lcov | 100.0 % (1578 of 1578) and 96.5 % (871 of 903), 98 of 98 cover points | 90 % | `make coverage` (`coverage-dec`) |
| Formal proofs at reduced sizes, unbounded (abc pdr or k-induction), with job completion stage by stage, and their cover tasks | 23 of 23 pass | all | `make formal` |
| Mutants killed (deliberate test bugs) | 30 of 30 | all | `make mutants` |
| Synthesis, default build: cells and area | 605,177 cells (113,766 flip-flops), 14.49 mm2 with the macros | | `make synth` |
| SRAM macros | 32 RM_IHPSG13_1P_256x48, 32 RM_IHPSG13_2P_256x8 | | `make synth` |
| Setup slack at 80 MHz before placement, slow (1.08 V, 125 C) and fast (1.32 V, -40 C) corner | +2.82 ns and +3.94 ns | at least 0 | `make synth` |

### HARQ soft-buffer manager

| Figure | Measured | Target | Make target |
|---|---|---|---|
| Input rate, K = 6144, E = 6912, cycles per beat | 1.031, every beat within one cycle plus one for each column end it crosses | one beat a cycle within a column, plus one cycle for each column end | `make test` (`test-harq-perf`) |
| Output rate within a block, cycles per beat | 1.000 (3 ceil(K/16) + 1 beats) | 1 | `make test` (`test-harq-perf`) |
| Sustained cycles per code block once the pipeline is full, K = 6144, E = 6912, N_cb = 18,528, COMBINE with write-back, back to back | 2452 | at most 2796 | `make test` (`test-harq-perf`) |
| Latency from last input beat to first output beat, `WBUF_N` = 2, earlier blocks sent, `i_llr_tready` high, four free status FIFO entries | 18 cycles | at most 40 | `make test` (`test-harq-perf`) |
| Store macro bits, compressed / uncompressed build | 7,798,784 / 14,680,064 = 53.1 % | at most 55 % | `make test` (`test-harq-store-bits`) |
| Working-buffer macro bits, two buffers | 393,216 (64 two-port macros) | | `make test` (`test-harq-store-bits`) |
| 1 % BLER after rv 0 and rv 2, K = 6144, E = 9216 each, COMBINE, decoder model at six iterations: compressed and uncompressed store | -2.075 dB and -2.162 dB Eb/N0 per transmission, 0.087 dB apart | within 0.1 dB | `make ber-harq` |
| Line and branch coverage of `rtl/htd_harq_*`, from `verilator_coverage` and lcov | 99.5 % (1293 of 1300) and 99.2 % (607 of 612), 24 of 24 cover points | 90 % | `make coverage` (`coverage-harq`) |
| Formal proofs at reduced sizes, with their cover tasks | 24 tasks in `make formal`: 16 unbounded (abc pdr or k-induction, the status bound among them), 4 bounded at depths 18 to 32, 4 cover tasks. `make formal-long` holds two bmc runs that the unbounded proofs subsume | all | `make formal` |
| Mutants killed (deliberate test bugs) | 28 of 30, two survivors waived with reasons | all | `make mutants` |
| Synthesis, default build at full size: cells and area | 59,839 cells (12,658 flip-flops), 35.44 mm2 with the macros | | `make synth-harq` |
| SRAM macros | 56 RM_IHPSG13_1P_2048x64 and 14 RM_IHPSG13_1P_4096x8 (store), 32 RM_IHPSG13_2P_512x8 and 32 RM_IHPSG13_2P_512x16 (working buffers) | | `make synth-harq` |
| Setup slack at 80 MHz before placement, slow and fast corner | +2.65 ns and +3.96 ns | at least 0 | `make synth-harq` |

`make synth` maps the design with Yosys (carry chains as Kogge-Stone adders) onto the IHP SG13G2 cells of the slow corner and times it with OpenROAD at both corners. The sixteen SISOs are identical, so Yosys shares their common schedule registers, and OpenROAD builds buffer trees for those nets before timing. Resets are false paths before placement, because they are not yet buffered. The worst setup path of the decoder runs from `i_paddr` to `o_prdata` through the APB read decode, within the port budgets of `syn/htd.sdc` (30 % of the period on each side). `make synth-harq` does the same for the HARQ block, whose worst path starts at a store macro output (9.0 ns clock to output at the slow corner) and ends at the register behind the first level of the bank select. Both show negative hold slack before placement (decoder -0.70 ns slow and -0.41 ns fast, HARQ -0.65 ns and -0.38 ns), because no hold repair runs there.

The error-rate sweep decodes the same frames with the compressed build, the uncompressed build (both with the bit-exact model) and the NumPy floating-point max-log-MAP model (`dv/model/float_ref.py`, one window per block). It runs from 0.45 to 1.05 dB in steps of 0.05 dB with 2000 frames per point, f1 = 263, f2 = 480 and SCALE 12. The 95 % intervals of the crossings (Wilson bounds at each point) are 0.823 to 0.874 dB for both fixed-point builds and 0.642 to 0.673 dB for floating point. The compressed and uncompressed builds made the same decision on every frame. The channel quantiser multiplies 2y/σ² by 4, a factor chosen from a 200-frame trial at 0.7 dB before the sweep, so that trial's frames do not form an independent check of it. A side run with one window over the whole block showed that the 32-step windows account for nearly all of the distance to floating point.

`make ber-harq` sends every frame through the HARQ model twice, once with the compressed and once with the uncompressed store, then decodes it with the decoder's bit-exact model at six iterations. Each frame is a random K = 6144 block, encoded, rate-matched to E = 9216 for rv 0 and for rv 2, and sent over BPSK on AWGN, the second transmission combined with the first (NEW then COMBINE, N_cb = K_w). The sweep runs from -2.30 to -1.90 dB Eb/N0 per transmission in steps of 0.05 dB with 2000 frames per point on a fixed seed, and the crossings are interpolated between the points around 1 % BLER. Only 12 to 41 block errors fall near each crossing, so the gap of 0.087 dB is uncertain by roughly 0.02 dB either way.

The mutant table `dv/mutants/mutants.tsv` holds deliberate test bugs: one-line RTL faults drawn with `shuf` by `dv/mutants/draw.sh`, half in control files and half in datapath files, each with the test that runs against it. The decoder rows M01 to M30 were drawn first. Row M12 left the table because its fault (a declaration width) fails lint, and M31 and M32 were drawn after it. Row M19 left it when the SISO's position became a port, because its line is gone. The HARQ rows M33 to M63 were drawn in one draw (`draw.sh -b harq`) once every HARQ unit had its tests, each with its unit test or else the shortest top-level HARQ test whose coverage run executes the line. They were written to the table before any run but committed only after their runs. M62 left the table because its fault does not build, and M63 replaced it. M59 first named `test-harq-smoke`, which never has a store read and write in one cycle, and now names `test-harq-framing`, which does. `dv/mutants/run.sh` applies each mutant to its own copy of the repository, lints every file list that names the mutated file with Verilator `-Wall` and runs the named test. Only a failed check kills a mutant: a FAIL line, a count with failures (the cycle watchdogs included) or an assertion. A survivor not listed in `dv/mutants/waivers.tsv`, a lint warning, a build error, a crash without a failed check or a run past 15 minutes fails `make mutants`. Two HARQ rows survive and are waived there with their reasons (M42 and M63, each a reset value that no output can see because the register is loaded before it is read). Each named test first runs once on one shared unmutated copy, which must pass. That copy is built without coverage or C++ optimisation and with `-fno-inline -fno-dfg --output-groups 4`, so a one-line fault changes only the generated C++ of its own module, and every mutant build starts from the copy's objects and recompiles that group alone. On two pinned cores (`MUTANT_JOBS=2`) the phase took 27 to 30 minutes and 58.5 CPU-minutes, 11.5 minutes of it for the unmutated copy, with 58 rows killed and the two waived rows surviving, while a layout ran on the other cores.

## Layout

The decoder has about 600,000 cells at full size, well past what the OpenROAD flow routes in a few hours, so `make pnr` lays out `htd_top` at a reduced size, `HTD_P_MAX` = 2 and `HTD_L_MAX` = 64 (K up to 128), with the default options. That size keeps two SISOs with their neighbour link, the bank network, the ingest rows, the hard-decision ring and both macro types (four RM_IHPSG13_1P_256x48 and four RM_IHPSG13_2P_256x8). The layout is hierarchical, with the flow's `BLOCKS` mode. `htd_siso` is hardened once as a block (`syn/htd_siso/config.mk`, a 1320 x 1120 um die, all pins on the north edge, its own power grid of Metal1 rails and TopMetal1 stripes) and placed twice as a macro in `htd_top` (`syn/config.mk`, a 2760 x 2000 um die, macros placed by `syn/macro_place.tcl`, pins by `syn/io.tcl`, the power grid of `syn/pdn.tcl`). Every SISO instance is the same module, because its segment arrives on the port `i_position`. The top reads its file list without `htd_siso.sv`, so the block's timing model stands in for it. Both runs use the SDC of `make synth` (`syn/htd.sdc`) with the slow and fast corners. `syn/pnr_report.py` reads the reports of both runs and fails on a missing report, section or unparsed line, on an unrouted net, a router DRC violation, parasitics that were not extracted, a clock period other than 12.5 ns or negative slack. `make pnr` then runs `gl-sim` and `gl-xreset` on the routed top netlist with the routed block netlist under it (`doc/test_plan.rst`, section 6).

`make pnr` has not passed, so no release is declared (see the known issues). The block reads only its own file list (`rtl/htd_siso.f`), and `make pnr-block` hardens it alone, which `make pnr` otherwise does first.

The second hierarchical attempt routed both runs without a router DRC violation. The block met every slack but kept one antenna violation, and the top missed by 0.115 ns of setup slack at the slow corner (`i_rst_n` to the reset pin of a SISO block, whose routed timing model asks for the reset 7.03 ns before the clock) and 0.057 ns of hold slack at the fast corner (an ingest row register to a data input of an LLR-buffer macro). Three changes followed.

- The reset of each SISO is registered at the top (design review L-3), so the port's input delay no longer sits in front of the block's reset tree.
- Hold at the SRAM inputs came out 0.26 ns worse with extracted parasitics than on the estimates of global routing (L-4). A design-wide hold margin of 0.5 ns stopped the top's hold repair after the clock tree at the repair's buffer limit (RSZ-0060, 9,965 buffers, 6,769 endpoints), and so did 0.3 ns, because every input and register path then asks for delay. The design-wide margin therefore stays at 0.2 ns, and `syn/hold.tcl` repairs only the nets into SRAM macro inputs to 0.5 ns after global routing, with every other net held (`SRAM_HOLD_SLACK_MARGIN`).
- Antennas are repaired after global routing with jumpers first and diodes only for what jumpers leave (`syn/antenna.tcl`, L-5), in place of the flow's diode-only round (`SKIP_ANTENNA_REPAIR` = 1). In the earlier block runs the detailed router joined the diodes of one net through Metal5, which left a 240 um Metal3 wire at the gate unprotected (cumulative area ratio 200.91 against 200), and a repair with a ratio margin found nothing to repair. A jumper breaks the long wire in the global route that the detailed router follows. The flow's rounds after detailed routing (`MAX_REPAIR_ANTENNAS_ITER_DRT`, five) are unchanged, and `syn/pnr_report.py` fails on any antenna violation left.

The table gives the block from a run of this revision from synthesis and the top from the second attempt. In the block's run the repair after global routing inserted 119 jumpers and 16 diodes, and the first detailed route left 24 antenna violations, which one round of 36 diodes and rerouting cleared. The top of the same run stopped once at the hold repair after the clock tree with the 0.5 ns margin, then continued from the clock tree with the hold repair of `syn/hold.tcl` (synthesis, floorplan and placement do not read the hold margin). Its global routing ended with no antenna violation after 79 jumpers and 12 diodes and with 271 hold buffers on the SRAM nets, and it was in the fifth iteration of its first detailed route (774 violations left after the fourth) when this revision was last updated, so the top has no figures from this revision and the hold and reset fixes are still untested in a routed top.

| Figure | Block `htd_siso`, this revision | Top `htd_top`, second attempt | Target | Make target |
|---|---|---|---|---|
| Instances after finish (fill cells excluded), utilisation of the standard-cell area | 50,406, 47.0 % | 60,586 with 10 macros, 45.2 % outside the macros | | `make pnr` |
| Routed nets | 50,387 of 50,387 | 60,721 of 60,721 | every net | `make pnr` |
| Router DRC violations after detailed routing and antenna repair | 0 | 0 | 0 | `make pnr` |
| Antenna violations after detailed routing and repair | 0 | 0 | 0 | `make pnr` |
| Setup WNS, slow and fast corner, extracted parasitics | +1.095 ns and +5.509 ns | -0.115 ns (TNS -0.205 ns) and +2.962 ns | at least 0 | `make pnr` |
| Hold WNS, slow and fast corner, extracted parasitics | +0.573 ns and +0.077 ns | +0.046 ns and -0.057 ns (TNS -0.495 ns) | at least 0 | `make pnr` |
| `top_gate` on the routed top netlist with the routed block netlist under it, bit-exact against the model | | pass, 39 checks, 0 failed (first top run of the second attempt) | pass | `make gl-sim` |
| Control outputs known after reset from X in Icarus, same netlists | | 7 of 7 in every cycle checked, 26 checks, 0 failed | 7 of 7 | `make gl-xreset` |

The block took 1 hour 57 minutes from synthesis to its abstract on an 8-core machine shared with other builds, 85 minutes of it in detailed routing with its antenna round.

`make pnr-harq` lays out the HARQ soft-buffer manager flat (`syn/harq/config.mk`, with the SDC, corners, antenna repair and hold margin of the decoder's top level) at `STORE_CAP` = 65,536 and the full `K_MAX` of 6144, because its store alone is 7.8 Mbit of SRAM macros at full size. The reduced store keeps every kind of macro of the full build at its full-size shape: 32 RM_IHPSG13_2P_512x8 and 32 RM_IHPSG13_2P_512x16 for the working buffers, 2 RM_IHPSG13_1P_2048x64 and 1 RM_IHPSG13_1P_4096x8 for the store, placed by `syn/harq/macro_place.tcl` in eight facing rows on a 3,400 x 3,340 um die. It then runs `gl-sim-harq` (a NEW and COMBINE pair with write-back and a read of the store, bit-exact against the model) and `gl-xreset-harq` on the routed netlist. No HARQ layout has finished. A first floorplan with streets of about 100 um left about 21,000 overflows after a probe global route. The second attempt widened the streets and channels and places both working buffers of a bank face to face across one channel (`syn/harq/macro_place.tcl`), because the select and accumulate logic of a bank reads and writes both buffers and, with the two buffers in separate halves, every such loop crossed about 1,200 um of the array. That run passed global placement and the clock tree with 139,142 instances, 67 macros and 36.6 % standard-cell utilisation on the 3,400 x 3,340 um die, with the decoder's earlier design-wide hold margin of 0.5 ns. It was still in global routing when this revision was last updated and was then stopped, so it ended without a result. A probe global route of its placed design, allowed to finish with congestion, left 1,278 overflows after 20 of 30 rounds (1,125 horizontal, 153 vertical), almost all in the 40 um gap between the two middle macro rows, which is all halo. Both gate-level checks pass on the synthesized netlist of the flow (`gl-sim-harq` 40 checks, `gl-xreset-harq` 26 checks, every control output known), not yet on a routed one.

## Known issues

Each line below is a failing check, a missed target, a feature not yet built or a weakness found, with its reason.

- `make pnr` has not passed, so there is no release of the decoder yet. The second hierarchical attempt missed at the top level by -0.115 ns of setup slack at the slow corner and -0.057 ns of hold slack at the fast corner, and left one antenna violation in the block. With the registered SISO reset, the hold repair at the SRAM inputs and the jumper-first antenna repair, the block now meets every criterion of the layout (section Layout), but the top's run of this revision had not finished when the revision was last updated, so no top-level figure and no gate-level result on the new netlists exists.
- The synthesis timing figures of `make synth` and `make synth-harq` come from the full-size netlists before placement, with wire-load models and OpenROAD buffer trees on high-fanout nets, and show negative hold slack at the SRAM data inputs (decoder -0.70 ns slow and -0.41 ns fast, HARQ block -0.65 ns and -0.38 ns) because no hold repair runs there. In the reduced layout the flow's hold repair works mostly on the input and reset paths, which start 0.2 ns after the clock edge at the port while the clock tree takes about 1.2 ns at the fast corner, and the routed top still misses hold by 0.057 ns there (first known issue).
- Coverage misses the saturation arm of the 32-bit idle and decode counters in `htd_iter_ctrl`, which needs 2^32 cycles without a block start, the two arms of the `sat_v` function in `htd_siso`, which run but which Verilator 5.052 does not count inside a function, the arms of `htd_acs_r4` that a parameter rules out, and the cleared write mask of the two-port wrapper's behavioural model, which only the HARQ block uses and whose runs count only `rtl/htd_harq_*` (all listed in `doc/test_plan.rst`, section 4.4). The HARQ coverage misses 7 lines and 5 branches of `rtl/htd_harq_*`, which `build/cov-harq/annotate` lists after a run. Code excluded with Verilator's pragmas has no coverage point, so a run cannot show that an unreachable arm was taken.
- With coefficients that form no permutation, a read and a write can meet on one a-priori word, and the read is dropped. The specification leaves those decisions unspecified, and the block still returns one status word and K bits.
- The metric bound program finds no input that spreads a metric vector beyond 251, so no run applies a shift of 2 and one bit of every compressed word goes unused.
- The proofs do not show that each SISO reaches the sub-bank that holds its position, which rests on the bit-exact simulations. The stage bounds of the job-completion proofs are safe rather than tight, the load proof takes well-framed streams only (framing faults rest on `top_framing`, `top_random` and `top_stress`), and the load, start and output proofs run the build with early stop only.
- The progress bound of the HARQ job controller (a status word within 24D + 25 + 3F cycles of its post for F at most D, the sum of the stage limits derived in `doc/test_plan.rst`, section 7.4.1) is proved unbounded by k-induction only for two working buffers and at two pairs of limits: D = 2, F = 2 (79 cycles, `harq_job-bound`) and D = 12, F = 4 (325 cycles, `harq_job-bound_paced`). Every stage limit is reached from reset, but the bound is 2F + 2 cycles above the slowest case known (73 cycles at D = F = 2), and no run has reached it.
- In simulation the reset register of each SISO starts low (`ifndef SYNTHESIS`), because the SISO's own assertions would otherwise check its random power-up state on the first clock edge, before the register has sampled `i_rst_n`. The random-initial-state tests therefore do not cover the one step a SISO can take from its power-up state. In hardware that step is masked at the top and the next edge resets the SISO, and the gate-level reset check from X covers it.
- The layered LDPC decoder for NR base graphs, which the requirements name as the user's next need after the HARQ block, is not built.
- The HARQ mutant rows were written to the table before their runs but committed after them, together with the change of M59's test and the removal of M62.
- The error-rate gap of `make ber-harq` (0.087 dB against 0.1 dB) rests on 12 to 41 block errors near each crossing, so it is uncertain by about 0.02 dB.
- `o_soft_tready` of the HARQ block depends on `i_soft_tuser` through two or three gates, because a discarded or cut beat is taken at once while a placed beat waits for the walk. The path fits the port budgets of `syn/htd.sdc`.
- The HARQ store's read path has been timed only before placement. Across the 28 mm2 macro field of the full store a further register stage may be needed, which the prefill queue depth allows.
- The exact cycles that both specifications give for register updates after a status word or an APB access, for `ERROR.FRAMING` and `ERROR.DISCARD`, for `CYCLE_COUNT` in the first cycle after reset, for an access whose setup phase falls in the last reset cycle, for the decode start of a waiting decoder job and for `DECODE_CYCLES` were measured at the ports by directed probes that are not part of `make test`. The committed tests check most of them only to within one or two cycles (`test-top-samecycle` pins the decoder's `ERROR.DISCARD` exactly).
- With `WBUF_N` = 3 the HARQ block's 40-cycle latency does not hold for a job behind one whose write-back waits for another job's write-back. A one-beat K = 40 job behind a K = 6144 job and a K = 40 job, both with write-back, presented its first output beat 1189 cycles after its input beat, because its output waits until the middle job's write-back starts. The specification gives the figure for `WBUF_N` = 2 only, and `test-harq-perf` measures the default build.
- A NEW job's prefill writes zeros at one group per cycle, the pace of a COMBINE prefill. No target needs it faster.
- The HARQ block has no finished layout, so `make pnr-harq` has not passed, and its gate-level checks have run on the synthesized netlist only. The second attempt had not finished global routing when this revision was last updated, and a probe global route of its placement still overflowed (1,278 after 20 of 30 rounds) in the gap between the two middle macro rows, which a next floorplan should widen to about 100 um. Its standard cells sit at 36.6 % utilisation, below the 40 to 50 % aimed for.
- The sixteen SISOs take about 8.4 mm2 of the estimated die, more than all SRAM macros, mostly in flip-flop state-metric and pipeline storage.
