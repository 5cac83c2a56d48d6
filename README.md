# Batna-OLT

Batna-OLT is the MAC subsystem of a 10.3125 Gb/s symmetric PON line terminal
for 256 logical links on up to 128 ONUs. It runs in one 78.125 MHz clock
domain with two 66-bit blocks per cycle in each direction, and it carries
stream RS(255,223) FEC both ways, burst-mode upstream reception and ranging to
the 16 ns time quantum. The target process is IHP SG13G2.

This is release 1.1, and the ID register reads 0xBA70_0101 (version 1.1).
Every feature of the requirements is built and tested, and the known issues
hold no data corruption, hang or missing feature.

Release 1.1 adds the first item of the later work, the 1.25 Gb/s upstream
receive path for mixed-rate ONUs, in the full and allocator builds: 1G
bursts with 8b/10b and optional frame-based RS(255,239) FEC share one TDMA
schedule with the 10G bursts, with discovery, ranging, placement and
allocation at both rates. It is tested at the unit and top levels, with
cover points of its own, proved where the proofs reach it, synthesized with
the full build and laid out unit by unit. The netlist of the whole build has
not been proved equal to its RTL (Known issues). Since release 1.0, a raise
of `WIN_TOL` or `RX_RESET_LEAD` is also refused while the schedule is busy,
placement takes the receiver reset lead into each window's earliest
arrival, and the burst receiver raises every receiver reset pulse in the
first cycle that the rule allows.

After release 1.1, a /V/ in the parity of a 1G FEC frame marks the frame
bad as the interface requires, every unit has been laid out again under a
hold budget that both sides of a path between units share, and
`make pnr-block` times the assembled block from the units' layouts. It meets
hold at both corners and misses setup at the slow corner on paths through
units (Known issues). The discovery hold after reset lasts the timeout that
discovery applies, plus 6,400 TQ, for every `ONU_TIMEOUT`, and discovery
opens one window every `DISC_PERIOD` for every 32-bit value, also across a
clear `DISC_EN`. The port counter `US_CODE_DROP` counts every 10G coding
drop, up to three in a cycle, in the cycle of its per-link count
(`top_code_drop_burst`, `us_mac_code_runs`), and two discovery bursts that
one window close cuts count two `BURST_CUT` (`us_sync_cut_pair`), all in
`make test`.

```
 AXI-S in --> bat_ds_mac --(2 x 64b+8c)--> bat_ds_pcs --> PMA TX (132b, laser enable)
                ^ GATE         ^ REGISTER
            bat_grant <----- bat_disc <-------------------+
          ^ dba    ^ host         | RTT                   | REGISTER_REQ / ACK, REPORT
    bat_dba   bat_regs FIFO       v                       |
      ^ REPORT      | expected-arrival list               |
 PMA RX --> bat_us_sync --(blocks + burst tag)--> bat_us_fec --> bat_us_mac --> AXI-S out
 (132b, signal detect, rx reset, rate)    | 1G windows                  ^ 1G frames | REPORT
 PMA RX 1G (16 UI) --> bat_us1g_pcs --> bat_us1g_fec --> bat_us1g_mac --+
 bat_time --> all units   bat_stats <-- per-link events   bat_regs <--> APB4, o_irq
```

The specification is in `doc/`: `interface.rst` (ports, registers, line and
frame formats, every number the tests use), `units.rst` (the contract between
units), `mpcp_model.rst` (the registration protocol models),
`design_review.rst` (the review findings and the tests that cover them),
`test_plan.rst` (tests and cover points) and `formal.rst` (the proofs). The register header for software is
`sw/bat_olt_regs.h`.

## Builds

The builds of `bat_olt` are set by the parameters `DBA_EN`, `STATS_EN` and
`US1G_EN`. Three are shipped, each with its own file list and top-level bench
list:

| build | file list | `DBA_EN` | `STATS_EN` | `US1G_EN` | bench list | top-level tests |
| --- | --- | --- | --- | --- | --- | --- |
| full, the default of `bat_olt` | `rtl/bat_olt.f` | 1 | 1 | 1 | `dv/tb/bat_tb_full.f` | `top_stats_*`, `top_1g_*`, `full_1g_*`, and `full_*`, which repeat a set of the reduced build's tests |
| allocator | `rtl/bat_olt_dba.f` | 1 | 0 | 1 | `dv/tb/bat_tb_dba.f` | `dba_*` and `alloc_1g_*` top-level tests |
| reduced | `rtl/bat_olt_min.f` | 0 | 0 | 0 | `dv/tb/bat_tb.f` | `top_*` with host grants |

Without the allocator the host grant FIFO is the only source of unicast
grants. With it, `bat_dba` grants every LLID that has admin enable set in
`LLID_CFG` from its REPORTs, and the host can still grant any LLID through the
FIFO, so the tests with host grants also run on the full build. Without
`bat_stats`, `bat_stats_port` keeps the port counters. CI lints, elaborates
and tests the three builds. The combination `DBA_EN = 0`, `STATS_EN = 1` is
not shipped or tested. The unit testbenches read the units' own file lists.

## Features

- Downstream: AXI4-Stream ingress with LLID check, padding, oversize, client
  error and underrun handling, LLID preamble with CRC-8, FCS, and the MAC
  Control multiplexer for REGISTER, GATE and client frames with timestamps
  written as the /S/ block leaves.
- Exact FEC overhead: MAC Control mirrors the codeword phase and deletion
  deficit and holds each frame by `P = 4 floor((p + N) / 27)`, so every /S/
  block reaches the line exactly Lds (10 cycles) after it leaves the MAC.
- Downstream PCS: 64B/66B encoding, idle deletion, the x^58 + x^39 + 1
  scrambler, RS(255,223) encoding at 16 symbols per cycle and the 64-block FEC
  buffer with overflow as a sticky fatal error.
- Burst receiver: delimiter search over all 132 bit offsets per cycle with a
  configured bit-error tolerance, alignment, end-delimiter look-ahead, a last
  codeword found from its parity headers when its end delimiter is lost, burst
  tags with the arrival time to the line bit, and the window check (accepted,
  unexpected, missed, cut, inactive LLID, collisions, receiver reset).
- Upstream decoder: two lanes with 16-symbol syndromes, riBM at two
  iterations per cycle and Chien/Forney at 16 positions per cycle, fixed
  latency of 56 cycles, shortened last codewords, corrections only on success,
  and codewords closer than the lanes can take marked bad and counted.
- Upstream MAC: seeded descrambling, 64B/66B decoding, CRC-8, LLID and FCS
  checks with drop counts, MPCP parsing with RTT, and whole-frame drops under
  client backpressure.
- Control plane: discovery windows, REGISTER handshake, LLID free list, deny,
  MPCP timeout, deregistration by timeout, host, ONU request and missing
  REGISTER_ACK, quarantine, discovery held after reset, RTT refreshed by every
  REPORT, grant placement with non-overlapping windows and a gap after each
  that keeps the decoder's spacing at every register setting, up to four
  grants per GATE with both halves of a split grant always in one GATE, late
  GATEs cancelled, the expected-arrival list.
- Allocator: one pass per allocation cycle (250 us to 2 ms) over the 256
  LLIDs, pipelined over its tables and bounded at 4,096 cycles; guaranteed
  parts first in rotation with credit for LLIDs left out, excess shared in
  four rounds and a remainder, REPORT-only polls, byte-to-TQ sizing with
  FEC overhead by reciprocal-and-correct dividers, grants split at the
  16-bit length, capacity taken from the schedule horizon.
- Per-LLID statistics: 26 counters per link in SRAM, counted at line rate in
  both directions with forwarding, snapshot-and-clear in one step, clear of
  all links, and the port counters.
- APB4 register file with RAM windows, host grant FIFO, port counters and a
  W1C interrupt.
- 1.25 Gb/s upstream (`US1G_EN = 1`): a second receiver input of 16 UI per
  cycle and a rate select driven with each window's receiver reset pulse;
  comma alignment at every offset with lock by strikes, 8b/10b decoding
  with running disparity, starts and FEC data ends found within bit errors,
  the /S/ arrival time to the UI; RS(255,239) decoding of FEC frames with a
  48-cycle key-equation solver and Chien/Forney, corrections on the way out
  of a store-and-forward frame buffer that carries each frame's context;
  CRC-8, LLID and FCS checks, MPCP parsing with RTT and a FIFO of its own,
  merged with the 10G output at frame boundaries; 1G window rules in the
  burst receiver; discovery at 10G, 1G or both in turn, the LLID's rate and
  FEC fixed at registration, per-rate gaps, grant lengths and allocator
  sizing; the 1G registers and counters.

## Measured results

Each figure names the make target that measured it and the build it was
measured on.

| figure | target | measured | make target |
| --- | --- | --- | --- |
| downstream throughput, back-to-back 64 to 2,000-byte frames | at least 99.9% of the exact bound | 100.000% (top level), 99.998% and 100.005% (pair testbench) | `make test` (top_ds_throughput, ds_throughput) |
| FEC buffer high-water mark | at most 48 blocks | 37 (2 base plus at most 35 displaced) | `make test` (ds_pcs_smoke, ds_throughput) |
| ranging error, ONUs at 0 to 20 km | within 1 TQ | worst 0.897 TQ over 128 ONUs, 0.879 TQ with 4 TQ of fiber drift | `make test` (top_register, top_scale_128, top_rtt_drift) |
| codewords with up to 16 symbol errors | all corrected | all corrected | `make test` (us_fec_correct, us_fec_shortened) |
| miscorrection in 10,000 codewords of 17 to 24 errors | none | none, all 10,000 marked failed | `make test` (us_fec_miscorrect) |
| decode latency | fixed, under 80 cycles | 56 cycles | `make test` (us_fec_latency) |
| upstream efficiency, 64 backlogged ONUs, 1 ms cycle | at least 80% of the FEC-reduced capacity | 82.0% of 10 Gb/s of MAC data times 27/31, allocator build | `make test` (dba_efficiency) |
| 1G ranging error, 1G ONUs at 0 to 20 km with sub-UI offsets | within 1 TQ | worst 0.594 TQ | `make test` (top_1g_ranging) |
| 1G codewords with up to 8 symbol errors | all corrected | all corrected, 1,437 codewords with 0 to 8 errors | `make test` (us1g_fec_correct) |
| 1G codewords of 9 to 12 errors | each as the reference decoder decides | 10,000 compared with galois, 1 corrected and 9,999 failed, each as galois decided | `make test` (us1g_fec_miscorrect) |
| 1G frames at the full 1.25 Gb/s rate | none lost | none lost: 2,560 back-to-back 64-byte FEC frames, and 2,000-byte FEC frames followed by minimum frames | `make test` (top_1g_fec_min, top_1g_fec_mix, us1g_fec_budget) |
| 1G frame buffer delivers every frame once, in order, with its own context | proved | bounded proof of 16 cycles at 4 buffer words and 2 queue entries, plain frames; the same checker bound into the unit bench at full size | `make formal`, `make test` (us1g_fec_*) |
| setup slack at 12.8 ns, slow corner, synthesis estimate of the layout | at least zero | +2.83 ns (estimated period 9.97 ns; -0.12 ns in the netlist before repair, on a path inside the 1G receiver's delineation stage, Known issues), full build with `US1G_EN = 1` | `make synth` (outside CI) |
| size of the full build | none | 535,181 cells, 74,464 registers, 65 SRAM macros, 14.49 mm2 of cells and macros (8.18 of standard cells) | `make synth` (outside CI) |
| netlist against RTL, full build | equivalent | not proved: two runs on the loaded machine ended without an answer at their time limits of 30 and 62 minutes, with no difference found (Known issues); each unit's own netlist is proved equivalent after layout by `make pnr` | `make synth-eq` (outside CI) |
| gate-level runs on the netlist in four-state simulation from X: `full_ds_bcast`, and `full_reset_x` (every control output known from the first reset edge on, each reset alone) | both pass | both pass | `make synth-sim` (outside CI) |
| line and branch coverage, cover points | 90% of lines and of branches, and of each new or changed unit, every cover point hit or listed unreachable | 97.9% of lines and 98.1% of branches after exclusions (96.8% and 97.0% before), each new or changed unit at 93% or more of both (`bat_us1g_pcs` 93.9% and 93.4%, `bat_us_mac` 99.7% and 99.4%, `bat_stats` 99.7% and 97.2%, `bat_us_sync` 100.0% and 99.3%), 184 of 185 cover points hit (46 of them on the 1G path) and one listed unreachable with its reason, from 36 runs of the coverage list | `make coverage` |
| mutants | every one killed | of the first 30, 27 killed, 2 proved equivalent by the equivalence proofs that `make mutants` runs, 1 waived with its reason; of the 12 drawn in the 1G units, 8 killed and 4 proved equivalent (mutants 32, 33 and 35 of `bat_us1g_pcs` by a miter of its delineation stage from reset, with five input facts assumed, Known issues), all in CI | `make mutants` |
| FEC buffer bound and window non-overlap | proved | proved by induction for the PCS, for the MAC's sideband rule (depth 5, full size, frames up to 2,000 bytes) and for placement of windows of both rates | `make formal` |
| LLID ownership in `bat_disc`, exactly-once counting in a `bat_stats` bank | proved | both by induction at small sizes (4 LLIDs, 4 links), the checkers also bound into the unit benches at full size | `make formal`, `make test` (`disc_smoke_fv`, `disc_quar_release`, `disc_quar_release_fv`, `stats_*_fv`) |

### Layout

`make pnr` synthesizes each unit of the full build alone and lays it out on
IHP SG13G2 with the stock OpenROAD-flow-scripts flow, from one `syn/config.mk`
and one SDC, `syn/bat_olt.sdc`, at 12.8 ns at the slow and fast corners, and
proves each routed netlist equal to its RTL. The full build has far more
than 40,000 cells, so it is laid out unit by unit and not whole (a whole run
was not tried). `syn/check_layout.py` fails the target on any unrouted net,
router DRC violation, negative setup or hold slack at either corner, a port
without both delays, a minimum port delay other than the SDC's budget, an
exception or other command that the SDC does not set, or a missing or
unparsed report. `bat_stats_port` is laid out inside `bat_stats`.
All fourteen units were laid out on the RTL of this version. Eleven were
laid out on the previous RTL, which they share, in three runs side by side
with 2 cores each (10 to 16 minutes a run, 1.5 to 5 minutes a unit), and
every figure of their rows came out as in the layouts before. `bat_us_mac`,
`bat_stats` and `bat_us_sync`, whose RTL changed, were laid out again under
the same SDC and config, in 2 to 3 minutes each. No ECO or metal-change
script was used or exists, and every row is a full run of `make pnr`.

The port budget is shared by the two sides of every path between units. A
unit assumes that an input may change at the clock edge and holds every
output for 0.1 ns, which leaves 0.1 ns, and the hold uncertainty of both
sides, for skew between the units' clock pins. The resets come only from the
block's ports and keep the block's budget of 0.64 ns. A path straight from
an input to an output of a unit has no hold check inside it, because the
registers at its two ends already hold it. The maximum delays give the far
side 30% of the period and assume a register beyond each port. The hold
repair works to a margin of 0.2 ns, and after routing some paths keep less
(down to +0.097 ns at the fast corner, into an SRAM of `bat_us1g_mac`).

| unit | cells | SRAM macros | area, um2 (macros) | utilisation | setup slow / fast, ns | hold slow / fast, ns | DRC | nets routed | routed netlist against RTL |
| --- | --- | --- | --- | --- | --- | --- | --- | --- | --- |
| `bat_time` | 361 | 0 | 5,097 | 0.517 | +7.760 / +8.319 | +0.547 / +0.199 | 0 | 354 of 354 | equivalent |
| `bat_ds_mac` | 27,383 | 0 | 390,386 | 0.461 | +2.915 / +4.045 | +0.531 / +0.193 | 0 | 27,973 of 27,973 | equivalent |
| `bat_ds_pcs` | 47,533 | 0 | 714,478 | 0.437 | +5.372 / +7.450 | +0.410 / +0.187 | 0 | 46,687 of 46,687 | equivalent |
| `bat_us_sync` | 48,316 | 0 | 609,945 | 0.434 | +2.087 / +3.709 | +0.389 / +0.187 | 0 | 48,237 of 48,237 | equivalent |
| `bat_us_fec` | 172,251 | 5 | 2,388,524 (263,104) | 0.431 | +3.200 / +7.547 | +0.315 / +0.138 | 0 | 169,108 of 169,108 | equivalent |
| `bat_us_mac` | 29,873 | 5 | 895,688 (481,333) | 0.433 | +1.647 / +3.514 | +0.277 / +0.099 | 0 | 29,620 of 29,620 | equivalent |
| `bat_us1g_pcs` | 14,162 | 0 | 170,388 | 0.427 | +0.635 / +3.122 | +0.534 / +0.191 | 0 | 14,255 of 14,255 | equivalent |
| `bat_us1g_fec` | 61,367 | 2 | 1,202,791 (310,308) | 0.432 | +3.361 / +6.503 | +0.477 / +0.173 | 0 | 60,074 of 60,074 | equivalent |
| `bat_us1g_mac` | 11,371 | 5 | 643,431 (481,333) | 0.423 | +5.480 / +7.352 | +0.253 / +0.097 | 0 | 11,311 of 11,311 | equivalent |
| `bat_disc` | 106,550 | 1 | 1,612,170 (70,850) | 0.459 | +1.429 / +3.684 | +0.532 / +0.181 | 0 | 104,462 of 104,462 | equivalent |
| `bat_dba` | 35,504 | 7 | 1,262,021 (728,250) | 0.449 | +1.098 / +3.959 | +0.318 / +0.148 | 0 | 36,014 of 36,014 | equivalent |
| `bat_grant` | 45,524 | 4 | 1,274,998 (602,601) | 0.436 | +0.970 / +3.229 | +0.299 / +0.149 | 0 | 45,079 of 45,079 | equivalent |
| `bat_stats` (with `US1G_EN = 1`) | 95,313 | 34 | 4,566,350 (3,273,070) | 0.429 | +1.299 / +5.649 | +0.271 / +0.114 | 0 | 94,395 of 94,395 | equivalent |
| `bat_regs` (with `STATS_EN = 1`, `US1G_EN = 1`) | 16,615 | 2 | 302,447 (98,977) | 0.482 | +2.111 / +3.913 | +0.412 / +0.163 | 0 | 19,319 of 19,319 | equivalent |

### Whole block

`make pnr-block` times the assembled block at both corners with every
unit's routed netlist, extracted parasitics and own clock tree, the glue of
`bat_olt` from synthesis and `syn/bat_olt.sdc` on the block's ports
(`tools/README.rst`, Block timing). The top has no layout, so the clock
reaches every unit at the same time and the wires between units have no
parasitics. Paths between units also get the 0.1 ns that the port budget
leaves for skew between the units' clock pins. On the layouts above, every
hold check is met, between units with at least +0.548 ns. Setup at the slow
corner fails between units, so the target fails (Known issues). The run took
20 s and 3 GB.

| worst slack, ns | slow | fast |
| --- | --- | --- |
| setup, whole block | -1.837 | +5.814 |
| setup, between units | -1.837 (2,630 endpoints negative) | +5.814 |
| hold, whole block | +0.253 | +0.097 |
| hold, between units | +1.540 | +0.548 |

The ten worst paths that the target lists run from `i_rst_n` through
`bat_dba` without a register into the first request stage of `bat_grant`.
Both units pad the path for hold, against the reset's budget in `bat_dba`
and against its own clock tree in `bat_grant`, and on the worst path 11
delay cells take 6.0 ns of it. The other failing endpoints are counted by
the target but not listed. A query of the same layouts, outside the target,
found most of them on paths from `bat_us_sync` through `bat_us1g_pcs` into
`bat_us1g_fec`, some on the reset path into `bat_dba`, `bat_regs` and a port
counter of `bat_stats`, and paths from the LLID state outputs of `bat_disc`
failing by less at some of the same endpoints. The receiving unit pads its
inputs for hold against its own clock tree, whose insertion delay reaches
2.7 ns at the slow corner in `bat_stats`, while the budget assumes that an
input may change at the edge. The worst hold between units is from
`bat_time`'s `now_r` into the 1G receiver's alignment stage.

## Known issues

- The timing of the whole block by `make pnr-block` fails setup at the slow
  corner by up to 1.84 ns on 2,630 endpoints between units. The worst paths
  run from `i_rst_n` through `bat_dba` into `bat_grant`, and most others
  from `bat_us_sync` through `bat_us1g_pcs` into `bat_us1g_fec` without a
  register (Whole block). Three layouts were tried: the first, whose units
  also padded every path straight through them for hold, missed by 4.89 ns,
  and the second, whose `bat_disc` decoded its LLID state outputs from the
  state flops, by 3.25 ns. The third missed by 1.839 ns on 3,372 endpoints,
  before `bat_us_mac`, `bat_stats` and `bat_us_sync` were laid out again
  for the coding-drop count and the second discovery cut. The units alone meet
  their port budget, which assumes a register beyond every port and an
  input that may change at the edge. Closing these paths needs a budget that
  knows the clock insertion delay of the driving unit, with the top's clock
  balanced across units, or a register on the paths.
- The top's clock distribution is not built, and `make pnr-block` takes
  the clock as reaching every unit at the same time as the block's `i_clk`.
  The layouts need it to reach every unit's clock pin within 0.1 ns of the
  others, and no later than 0.45 ns after the block's `i_clk` at the fast
  corner, because a unit times the resets from its own clock pin with the
  block's budget of 0.64 ns and keeps as little as +0.496 ns of reset hold
  slack (`bat_regs`, review row M52).
- `make synth-eq` has not proved the netlist of the full build equal to its
  RTL. Two runs on the loaded machine ended without an answer, at time
  limits of 30 and 62 minutes, with about 49,000 compare points still open
  after the first and no difference found. The build has grown from 457,000
  to 535,000 cells. Each unit's routed netlist is proved equal to its RTL by
  `make pnr`, so only the glue of `bat_olt` and the synthesis of the whole
  build are left unproved.
- The longest paths of the 1G path run 65 to 70 cells deep within one
  cycle: from `localTime` through the 1G receiver's window check and byte
  pass into the 1G FEC encoder's store, and from the burst receiver's slot
  registers through that window check (`bat_us1g_pcs` decides a first start
  from `i_arm1g` of the same cycle, as its unit notes require) back into the
  receiver's window tracker. They meet 12.8 ns by the synthesis estimate of
  the whole build, which has +2.83 ns to spare. In the netlist before repair
  a path inside the delineation stage (from its code-group word to its
  output items) misses by 0.12 ns. That path lies
  inside `bat_us1g_pcs` and meets the clock after its layout.
- The gate-level runs of `make synth-sim` carry no 1G traffic.
- Synthesis warns that four array reads may pass the end of their array
  (`bat_regs.sv` line 316, `bat_us1g_pcs_frame.sv` lines 209, 430 and 457),
  where simulation gives X and the netlist any value. `make elab` warns of
  the same reads and, in the allocator and full builds, of a fifth
  (`bat_us1g_pcs_align.sv` line 187). The case arms of the `bat_regs` read
  keep its index in range. The four PCS reads have not been examined.
- The proofs of mutants 32, 33 and 35 are made on the delineation stage of
  `bat_us1g_pcs`, not on the whole unit, whose miter did not finish in a
  time that CI allows. They assume five facts of the stage's inputs, argued
  from the RTL of the gearbox and `bat_time` in
  `dv/mutants/bat_mut_us1g_pcs_frame.sv` but not proved (`doc/formal.rst`,
  Equivalent mutants).
- A raise of `WIN_TOL` or `RX_RESET_LEAD` is taken only while the schedule
  is idle (`STATUS.SCHED_BUSY` clear), so raising either in service needs
  discovery, the allocator's LLIDs and host grants stopped until the
  schedule drains (`doc/interface.rst`, Grant arithmetic). A raise while
  busy completes with PSLVERR and has no effect.
- The gap after a window keeps each burst clear of its neighbours from
  delimiter to end delimiter, but a burst that lands `WIN_TOL` late keeps its
  laser on until its window end plus `WIN_TOL + LASER_OFF`, which overlaps
  an early neighbour's laser-on time whenever `GUARD` is below `2 WIN_TOL`.
  The OLT does not rely on what is sent during laser-on time.
- When the end delimiter after a full 27-block last codeword is missed (lost,
  or more than 3 bit errors, about 6.9 x 10^-7 of such bursts at a bit error
  ratio of 10^-3), the burst counts a cut and the blocks that follow up to
  the window limit reach the decoder as codewords of whatever the line
  carried. Nothing of the burst is lost, but the FEC counts and MAC drop
  counts that these codewords add depend on the line.
- The end delimiter rules leave residual rates of false burst ends, given in
  the interface specification (Upstream burst reception). With random
  payloads an error-free burst ends early, with no count, at about
  4.9 x 10^-15 of codewords (about every 1.3 years at full upstream load),
  half of it from a data block at codeword position 0 within 3 bit errors of
  the end delimiter. A client frame can also be built to scramble into the
  end delimiter and end its own ONU's burst.
- A discovery burst whose last codeword has 27 data blocks and whose end
  delimiter is lost has no parity-header end, so it stays open to the
  discovery limit and a later burst in that window counts a collision.
- Of the allocator's three mutants one is killed, one is proved equivalent
  and one is waived (`dv/mutants/waived.txt`).
- The first client frame after every sweep is discarded, even from a client
  that was reset at the same time.
- In a discovery window, a delimiter that starts inside the last parity
  blocks of an earlier burst, before its end delimiter, counts no
  `COLLISION` when the earlier burst's end delimiter lies in a block pair
  that the receiver keeps from before the delimiter (up to 131 bits before
  the end delimiter). The interface asks for a collision for a delimiter
  inside a burst. Found by reading the aligner, not by a test.
- A 1G start 2 to 5 TQ before a discovery window, with signal detect high
  into the window, counts no `COLLISION` when signal detect falls in the
  window, in the RTL and in the testbench's receiver model. The interface's
  rule ("no start found in the window while it was high") reads as one.
  Found by a probe of the 1G receiver, not in the suite.
- The burst overheads reach an ONU only in its REGISTER, while placement
  reads them for every request, so a change of `LASER_ON_1G`,
  `SYNC_TIME_1G` or the 10G overheads must wait until no ONU of that rate is
  registered or registering, and `OLT_MAC` must be changed with MPCP frames
  stopped (`doc/interface.rst`, MPCP frames). The register file does not
  enforce either rule.
- Some 1G tests check less than their names suggest: `top_1g_switch_errors`
  compares counter totals after the run, not the cycle of each count (that
  is checked at unit level by `stats_rate_1g`); `full_1g_mixed_dba` and
  `alloc_1g_mixed_dba` check that every ONU is served in order with valid
  grants, but compare no grant with the allocation model (`dba_1g_mixed`
  does, at unit level); `us1g_pcs_wrap` does not check that a window spans
  the wrap; `top_1g_discovery` has no partial overlap of two bursts;
  `full_1g_disc_deny` does not check the rate of each deny; and
  `ds_mac_mpcp_sample` checks the 1G fields of MPCP frames only. The 1G PCS
  bench's check of damaged frames compares their data bytes only, so a frame
  whose damaged byte is not zero passes it whether it is marked bad or not
  (`us1g_pcs_errprop` checks the mark itself). The relock after lost lock is
  tested with signal detect low for one word, not with a receiver reset
  pulse or a drop of the rate in the same place.
- Several unit benches change a setting (`i_cfg`, a reset, a time jump) with
  a blocking write right after a clock edge, which the two simulators may
  order differently by one cycle: `tb_grant`, `tb_grant_1g`, `tb_dba`,
  `tb_dba_1g`, `tb_disc` and `tb_us_sync`. No check is known to depend on
  that cycle, and all of them pass under both simulators where run.
- A /V/ that the ONU sends in place of a byte of a 1G FEC frame, after a
  bit error in the code-group before it that leaves the other running
  disparity, arrives as a disparity error (a K30.7 in the other column). It
  is then left to the decoder and does not mark the frame bad, so the frame
  is delivered when the decoder corrects it (review row M51). No test
  covers the case.
- The interface leaves some outcomes of damaged 10G upstream blocks open,
  and no test checks them: an all-idle block inside a frame, an error block
  in place of a terminate block with another frame behind it in the burst,
  an error block in place of a /S/ block, and a sync header of 00 or 11
  inside a frame. That an /S/ block inside a frame ends the frame as a
  coding drop and opens a new one, and that a frame still open at the end
  of its burst is a coding drop, is stated in the unit notes (`bat_us_mac`)
  only. `top_code_drop_burst` and `us_mac_code_runs` test both. Whether a 1G FEC frame of exactly 2,001 bytes has reached the
  length limit at its last FCS byte is also open.
- The time-wrap tests preset `localTime` through a testbench backdoor, because
  reaching 2^32 TQ from reset takes billions of cycles.

## Build and test

The tools and the step each one runs are listed in `tools/README.rst`. The
test command, which CI runs through `.ci/run`, is:

    make lint elab test coverage mutants formal

`make model` (the Murphi models, which need the `rumur` package),
`make synth`, `make synth-eq`, `make synth-sim` and `make pnr` run outside
CI.
Build products go under `build/`. `JOBS` sets the number of parallel jobs and
defaults to the number of cores.

A clean clone of the present tree with an empty `HOME` passed `.ci/run` in
62.0 minutes on two cores (`taskset -c 0,1 env JOBS=2 .ci/run`, with little
else running on the machine's other cores): `make test` 23.3 minutes,
`make coverage` 28.1, and `make lint`, `make elab`, `make mutants` and
`make formal` 10.6 together. On eight cores (`JOBS=8`) the tree before the
discovery fixes took 21.6 minutes, with `make test` 4.3 and `make coverage`
13.1, and the tree before the coding-drop count took 5.2 minutes for
`make test`. The present tree was not timed on eight cores. Release 1.1 took 93.5 minutes in the same way,
with `make test` at 40.9 minutes, on a machine loaded by other work. To stay
inside the two-hour limit, the further seeds of 32 long tests run only in
`make test-more` (all 32 passed on every seed on the RTL of release 1.1,
run with `--only`, and were not run again after the parity fix), and the
coverage list runs its top-level tests on the full build alone (Coverage in
`doc/test_plan.rst`).

| target | what it does |
| --- | --- |
| `make lint` | Verilator `-Wall` and slang on the shipped build, Verible format check, and a Verilator read of each testbench of `dv/tests/tests.txt` (every distinct top and file list) with the options of the coverage build |
| `make elab` | synthesis reads the design and refuses latches, loops, undriven and multiply driven nets |
| `make test` | every test of `dv/tests/tests.txt` on the simulator with its fixed seeds; the runs of a testbench without a C model share one compile; tests in `dv/tests/known_fail.txt` are reported but do not fail the target |
| `make mutants` | the deliberate RTL faults of `dv/mutants/mutants.tsv`, each on a copy of the RTL and run against the test of its row, seed by seed until one fails, and the equivalence proofs of the mutants in `dv/mutants/equivalent.txt` |
| `make formal` | the SymbiYosys proofs in `formal/` |
| `make coverage` | the tests of `dv/tests/coverage.txt` under Verilator with line and branch coverage and the cover points; each testbench is built once for all its runs |
| `make test-more` | `make test` with the further seeds that some long tests list as `more=`, outside CI |
| `make test-verilator` | every test of `dv/tests/tests.txt` under Verilator, outside CI |
| `make pnr` | synthesis, layout and the routed-netlist equivalence proof of each unit of the full build, checked by `syn/check_layout.py` (`PNR_UNITS` picks units) |

`dv/tests/run.py` runs the tests of both simulators in a pool of `JOBS`
processes, with the time limit of each run taken from the test list, and
ends with a line `N passed, N failed`. `make coverage` runs each test of
`dv/tests/coverage.txt` on the seeds given there. That list holds the
top-level and unit tests that the figures need, and the test plan (Coverage)
names every test left out of it with the reason. The target fails
on a failing test that is not in `dv/tests/known_fail.txt`, on a test that
does not build or start, on either figure below 90% of the shipped RTL (the
three builds merged), on a cover point of the test plan that is neither hit
nor listed as unreachable, and on a test that is neither in the coverage
list nor left out in the test plan. Verilator 5.052 has no separate branch
coverage, so branches are the arms of each `if` and `case` that its line
coverage records.
