# Hull-TDEC

Hull-TDEC is a radix-4 LTE turbo decoder engine with up to sixteen SISOs and dynamic compression of its modulo-normalized state metrics, written in SystemVerilog for IHP SG13G2 at 80 MHz. Firmware posts job descriptors over APB4, channel LLRs arrive on an AXI4-Stream input, and hard decisions leave on an AXI4-Stream output with one status word per block.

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

## Features

- Code blocks of every size K from 40 to 6144 for which one of the SISO counts P = 16, 8, 4, 2 and 1 gives an even segment length K/P of 32 to 384, with P the largest such count. These are all 188 sizes of the LTE interleaver table and 380 of the 764 multiples of 8 from 40 to 6144 (`test-top-table` posts each of them). A multiple of 8 whose largest fitting P leaves a segment over 384 (for example K = 6136, which splits only into four segments of 1534) is refused at post.
- QPP coefficients, iteration limit (1 to 8), extrinsic scale and CRC-24 polynomial from each descriptor. The engine holds no table of the standard's parameters.
- Scaled max-log-MAP with 10-bit modulo state metrics, sliding windows of 32 steps and boundary metrics carried over from the previous iteration.
- Dynamic state-metric compression (rotation, width evaluation, adaptive shift to 8 bits) in front of every window and boundary memory.
- CRC-24 early stop, and a CRC check of the delivered bits in the status word.
- Four-entry descriptor queue, per-stage job contexts, abort by job tag, framing checks with a first-beat marker.
- Build options `COMPRESS_EN` and `EARLY_STOP_EN`.

The interface is specified in `doc/interface.rst`, the microarchitecture is described in `doc/architecture.rst`, and the design review is kept in `doc/design_review.rst`. The register map for software is `include/htd_regs.h`.

## Building and testing

The test command is

```
make -j$(nproc) lint test elab
```

`make lint` runs Verilator `-Wall` and slang on the four builds (`COMPRESS_EN` and `EARLY_STOP_EN` each 0 or 1). `make test` runs the unit and top-level tests and ends with a line `N passed, N failed`. `make elab` has Yosys read each build and fails on any latch, combinational loop, undriven or multiply driven net. `.ci/run` installs what it needs, runs this command, and then runs the sign-off checks `make coverage formal` and `make mutants`. `make synth`, `make pnr`, `make ber` and `make ber-quick` run outside CI. A full `.ci/run` from a fresh clone with an empty HOME took 24 minutes on an 8-core machine, while a layout run used six of its cores.

The tools are Verilator 5.052, slang, Yosys 0.69 with its built-in slang front end, SymbiYosys with Yices, Verible, lcov, Icarus Verilog 13, the OpenROAD flow scripts and g++. The IHP SG13G2 kit is read from `$PDK_ROOT` and nothing of it is copied into the repository.

Unit testbenches exist for the hardest units (SISO, decode core, ingest, register file, packer, compressor). The top-level testbench in `dv/tb` is class-based and constrained-random, with a scoreboard that checks every hard-decision bit and status field against the bit-exact C++ reference model in `dv/model`, called through DPI-C. The reference model and nearly all of the top-level tests were written from `doc/interface.rst` without reading the RTL. `test-top-p2` builds the testbench and the model at the array size of the layout and runs `top_gate` and `top_smoke` there. `doc/test_plan.rst` maps the features to the tests and lists the cover points, the proofs and the gate-level checks.

## Measured results

The table lists the measured figures against the requirements' targets, with the make target that measured each.

| Figure | Measured | Target | Make target |
|---|---|---|---|
| Cycles per block, K = 6144, six iterations, back to back, no early stop | 2796 | at most 3277 | `make test` (`test-top-perf`) |
| Throughput at 80 MHz, same case | 175.8 Mb/s | at least 150 Mb/s | `make test` (`test-top-perf`) |
| Switch cycles at each block start of 6144, 1024, 6144 and 6144, 40 (CRC stop after one half-iteration), 48 and 6144, 40, 6144 | 25 | at most 40 | `make test` (`test-top-perf`) |
| Starved cycles in the same sequences | 0 | reported | `make test` (`test-top-perf`) |
| Output words per cycle, K = 6144, no backpressure | 1.00 | 1 | `make test` (`test-top-perf`) |
| K = 6144 load time with decode reads taking two of every eight cycles | 1541 cycles | about 1600 | `make test` (`test-ingest`) |
| State-metric memory bits, compressed / uncompressed build | 40,832 / 56,320 = 72.5 % | at most 78 % | `make test` (`test-sm-bits`) |
| 1 % FER point, K = 6144, six iterations, compressed build | 0.842 dB | | `make ber` |
| 1 % FER point, uncompressed build | 0.842 dB (compressed is 0.000 dB away) | within 0.1 dB | `make ber` |
| 1 % FER point, floating-point max-log-MAP | 0.655 dB (compressed is 0.187 dB away) | within 0.3 dB | `make ber` |
| Line and branch coverage of `rtl/` (default build), from `verilator_coverage` and lcov | 100.0 % (1567 of 1567) and 98.0 % (4134 of 4217), 98 of 98 cover points | 90 % | `make coverage` |
| Formal proofs at reduced sizes, unbounded (abc pdr or k-induction), with job completion stage by stage, and their cover tasks | 23 of 23 pass, 13 minutes with `-j2` | all | `make formal` |
| Mutants killed (deliberate test bugs) | 31 of 31 | all | `make mutants` |
| Synthesis, default build: cells and area | 602,659 cells (113,766 flip-flops), 14.48 mm2 with the macros | | `make synth` |
| SRAM macros | 32 RM_IHPSG13_1P_256x48, 32 RM_IHPSG13_2P_256x8 | | `make synth` |
| Setup slack at 80 MHz before placement, slow (1.08 V, 125 C) and fast (1.32 V, -40 C) corner | +2.97 ns and +3.94 ns | at least 0 | `make synth` |

`make synth` maps the design with Yosys (carry chains as Kogge-Stone adders) onto the IHP SG13G2 cells of the slow corner and times it with OpenROAD at both corners. The sixteen SISOs are identical, so Yosys shares their common schedule registers, and OpenROAD builds buffer trees for those nets before timing. Resets are false paths before placement, because they are not yet buffered. The worst setup path runs from `i_psel` to `o_pslverr` through the APB decode, within the port budgets of `syn/htd.sdc` (30 % of the period on each side).

The error-rate sweep decodes the same frames with the compressed build, the uncompressed build (both with the bit-exact model) and the NumPy floating-point max-log-MAP model (`dv/model/float_ref.py`, one window per block). It runs from 0.45 to 1.05 dB in steps of 0.05 dB with 2000 frames per point, f1 = 263, f2 = 480 and SCALE 12. The 95 % intervals of the crossings (Wilson bounds at each point) are 0.823 to 0.874 dB for both fixed-point builds and 0.642 to 0.673 dB for floating point. The compressed and uncompressed builds made the same decision on every frame. The channel quantiser multiplies 2y/σ² by 4, a factor chosen from a 200-frame trial at 0.7 dB before the sweep, so that trial's frames do not form an independent check of it. A side run with one window over the whole block showed that the 32-step windows account for nearly all of the distance to floating point.

The mutant table `dv/mutants/mutants.tsv` holds deliberate test bugs: one-line RTL faults drawn with `shuf` by `dv/mutants/draw.sh`, half in control files and half in datapath files, each with the unit test that runs against it. Row M12 left the table because its fault (a declaration width) fails lint and so does not build, and two rows were drawn to replace it. `dv/mutants/run.sh` applies each mutant to its own copy of the repository, lints the whole design there with Verilator `-Wall` and runs the named test. Only a failed check kills a mutant: a FAIL line, a count with failures (the cycle watchdogs included) or an assertion. A survivor, a lint warning, a build error, a crash without a failed check or a run past 15 minutes fails `make mutants`. Each test first runs once on an unmutated copy, which must pass. That copy starts from the objects left by `make test`, and every mutant build of the test starts from its objects, so make recompiles only the generated C++ files whose text the fault changed. A test binary is stopped at its first failed check, and the later builds of that test are then skipped. With four mutants at a time on an 8-core machine that other jobs were also loading (load average about 12.5), `make mutants` took 6.5 minutes and 26 CPU-minutes. The earlier script, which built every mutant from scratch and ran each test to its end, took 30 minutes on the same machine under the same load.

## Layout

The full design has about 600,000 cells, well past what the OpenROAD flow routes in a few hours, so `make pnr` lays out `htd_top` at a reduced size: `HTD_P_MAX` = 2 and `HTD_L_MAX` = 64 (K up to 128), with the default options. That size keeps two SISOs with their neighbour link, the bank network, the ingest rows, the hard-decision ring and both macro types (four RM_IHPSG13_1P_256x48 and four RM_IHPSG13_2P_256x8) in the layout. It uses the same RTL and file list as every other build, the SDC of `make synth` (`syn/htd.sdc`), and one flow configuration, `syn/config.mk`, with the power grid of `syn/pdn.tcl` (Metal5 stripes join the macros' Metal4 supply pins to the TopMetal1 grid). `syn/pnr_report.py` reads the flow's reports and fails on a missing report, section or unparsed line, on an unrouted net, a router DRC violation or negative slack. `make pnr` then runs `gl-sim` and `gl-xreset` on the routed netlist (`doc/test_plan.rst`, section 6).

`make pnr` has not passed yet. The table gives the figures of the second run, the best so far, which had not finished detailed routing when it was stopped (see the known issues). The instance count and utilisation are the flow's own figures after global routing. The slack per corner was taken by running `syn/pnr_corners.tcl` on the flow's database after global routing, with global-route parasitics, outside the make target. The gate-level checks ran through `make gl-sim gl-xreset` with `GL_NETLIST` set to the flow's synthesized netlist, and to a netlist written from the same database after global routing.

| Figure | Measured | Target | Make target |
|---|---|---|---|
| Instances after global routing (tie cells and repair buffers included), utilisation of the core of the 2 x 2 mm die | 154,543, 66.9 % | | `make pnr` (stopped in routing) |
| Setup WNS and TNS after global routing, slow corner (1.08 V, 125 C) | -0.001 ns and -0.001 ns | at least 0 | `syn/pnr_corners.tcl` on the flow's database |
| Setup WNS after global routing, fast corner (1.32 V, -40 C) | +2.360 ns | at least 0 | `syn/pnr_corners.tcl` on the flow's database |
| Hold WNS after global routing, slow and fast corner | +0.481 ns and +0.197 ns | at least 0 | `syn/pnr_corners.tcl` on the flow's database |
| Routed nets and router DRC violations | not reached | every net, 0 | `make pnr` (stopped in routing) |
| `top_gate` on the flow's synthesized netlist, bit-exact against the model | pass, 39 checks, 0 failed | pass | `make gl-sim` |
| `top_gate` on the netlist after clock-tree synthesis, hold repair and global routing | pass, 39 checks, 0 failed | pass | `make gl-sim` |
| Control outputs known after reset from X in Icarus, on both netlists | 7 of 7 in every cycle checked, 26 checks, 0 failed | 7 of 7 | `make gl-xreset` |

## Known issues

Each line below is a failing check, a missed target, a feature not yet built or a weakness found, with its reason.

- `make pnr` misses its target after two runs, so there is no release yet. The first run was stopped at the floorplan: with the flow's default mapping, which leaves about 120,000 buffers for the floorplan to remove, the 1.8 x 1.8 mm die was 88 % full. The second run used a 2 x 2 mm die and area mapping. Its power grid first failed, because Metal5 stripes in the standard-cell grid left channels between the macros that the grid generator could not repair. With Metal5 stripes over the macros only it went on from the grid step, closed hold at both corners after global routing, and left a setup WNS of -0.001 ns at the slow corner on the combinational path from `i_rst_n` through the APB access qualifier to `o_pslverr`, which takes the input and output budgets of `syn/htd.sdc` and the delay of the reset tree. The first pass of its detailed routing took 74 minutes on six threads, with a CI run beside it, and left 71,628 violations for the later passes, which had not finished when the run was stopped, so routed nets, DRC and routed timing are not known. From synthesis to the end of global routing the run took about 100 minutes. The RTL fix foreseen for that path is to keep `i_rst_n` out of the `o_pslverr` decode, which is allowed because `o_pready` is low in reset. A routed layout and the gate-level test of the routed netlist are still outstanding.
- The synthesis timing figures of `make synth` come from the full-size netlist before placement, with wire-load models and OpenROAD buffer trees on high-fanout nets, and show negative hold slack at the SRAM data inputs (-0.70 ns slow, -0.41 ns fast) because no hold repair runs there. In the reduced layout the flow's hold repair closed every hold path after global routing, with 4,637 delay and buffer cells, mostly on the input and reset paths, which start 0.2 ns after the clock edge at the port while the clock tree takes about 1.2 ns at the fast corner.
- The output runs one cycle slower per segment when L is not a multiple of 32, and the packer leaves two idle cycles between blocks. The one-word-per-cycle figure above holds for K = 6144.
- Coverage misses the saturation arm of the 32-bit idle and decode counters in `htd_iter_ctrl`, which needs 2^32 cycles without a block start, the two arms of the `sat_v` function in `htd_siso`, which run but which Verilator 5.052 does not count inside a function, and the arms of `htd_acs_r4` and `htd_siso` that a parameter or the SISO's position rules out (listed in `doc/test_plan.rst`, section 4.4). Code excluded with Verilator's pragmas has no coverage point, so a run cannot show that an unreachable arm was taken.
- The qualifiers `fetch_start_r` and `fetch_tail_r` in `htd_siso` have no reset, although control state should be reset. They are written in every fetch cycle and used in the cycle after it, and the tests from eight random initial states pass, but coverage shows some SISOs taking their arms before their first fetch.
- The testbench's post helper counts any refusal of a valid descriptor as a full queue without reading the queue level, so tests that retry through it cannot catch a false full refusal. `top_table` reads the level before each post and does catch one.
- With coefficients that form no permutation, a read and a write can meet on one a-priori word, and the read is dropped. The specification leaves those decisions unspecified, and the block still returns one status word and K bits.
- Under the metric bound the compressor never applies a shift of 2, so one bit of every compressed word is never used.
- The proofs do not show that each SISO reaches the sub-bank that holds its position, which rests on the bit-exact simulations. The stage bounds of the job-completion proofs are safe rather than tight, the load proof takes well-framed streams only (framing faults rest on `top_framing`, `top_random` and `top_stress`), and the load, start and output proofs run the build with early stop only.
- The switch cycles (25) are above the architecture's estimate of about 15, because a job starts only after the previous job's stop decision. The target of 40 is met.
- The CI run takes 24 minutes on 8 cores and would take several times as long on a 2-core machine.
- The sixteen SISOs take about 8.4 mm2 of the estimated die, more than all SRAM macros, mostly in flip-flop state-metric and pipeline storage.
