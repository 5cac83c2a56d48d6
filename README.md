# Batna-OLT

Batna-OLT is the MAC subsystem of a 10.3125 Gb/s symmetric PON line terminal
for 256 logical links on up to 128 ONUs. It runs in one 78.125 MHz clock
domain with two 66-bit blocks per cycle in each direction, and it carries
stream RS(255,223) FEC both ways, burst-mode upstream reception and ranging to
the 16 ns time quantum. The target process is IHP SG13G2.

```
 AXI-S in --> bat_ds_mac --(2 x 64b+8c)--> bat_ds_pcs --> PMA TX (132b, laser enable)
                ^ GATE         ^ REGISTER
            bat_grant <----- bat_disc <-------------------+
                ^ host grants     | RTT                   | REGISTER_REQ / ACK, REPORT
            bat_regs FIFO         v                       |
                | expected-arrival list                   |
 PMA RX --> bat_us_sync --(blocks + burst tag)--> bat_us_fec --> bat_us_mac --> AXI-S out
 (132b, signal detect, rx reset)                                      | REPORT
 bat_time --> all units   bat_stats_port <-- events   bat_regs <--> APB4, o_irq
```

The specification is in `doc/`: `interface.rst` (ports, registers, line and
frame formats, every number the tests use), `units.rst` (the contract between
units), `mpcp_model.rst` (the registration protocol models),
`design_review.rst` (the review findings and the tests that cover them),
`test_plan.rst` (tests and cover points) and `formal.rst` (the proofs). The register header for software is
`sw/bat_olt_regs.h`.

## Builds

The builds of `bat_olt` are set by the parameters `DBA_EN` and `STATS_EN`,
each with its own file list:

| file list | `DBA_EN` | `STATS_EN` | contents |
| --- | --- | --- | --- |
| `rtl/bat_olt.f` | 1 | 1 | the full build, and the default of `bat_olt` |
| `rtl/bat_olt_dba.f` | 1 | 0 | the allocator, with the port counters only |
| `rtl/bat_olt_stats.f` | 0 | 1 | the per-LLID counters, with host grants only |
| `rtl/bat_olt_min.f` | 0 | 0 | the reduced build |

Without the allocator the host grant FIFO is the only source of unicast
grants. With it, `bat_dba` grants every LLID that has admin enable set in
`LLID_CFG` from its REPORTs, and the host can still grant any LLID. Without
`bat_stats`, `bat_stats_port` keeps the port counters. CI lints and
elaborates every build. The top-level testbench picks its build from its
file list (`dv/tb/bat_tb.f`, `bat_tb_dba.f`, `bat_tb_stats.f`,
`bat_tb_full.f`), and `dv/tests/tests.txt` names the list of every test.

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
  configured bit-error tolerance, alignment, end-delimiter look-ahead, burst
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
  REPORT, grant placement with non-overlapping windows, up to four grants per
  GATE, late GATEs cancelled, the expected-arrival list.
- APB4 register file with RAM windows, host grant FIFO, port counters and a
  W1C interrupt.

## Measured results

Figures are from the reduced build. Each names the make target that measured
it.

| figure | target | measured | make target |
| --- | --- | --- | --- |
| downstream throughput, back-to-back 64 to 2,000-byte frames | at least 99.9% of the exact bound | 100.000% (top level), 99.998% and 100.005% (pair testbench) | `make test` (top_ds_throughput, ds_throughput) |
| FEC buffer high-water mark | at most 48 blocks | 37 (2 base plus at most 35 displaced) | `make test` (ds_pcs_smoke, ds_throughput) |
| ranging error, ONUs at 0 to 20 km | within 1 TQ | worst 0.897 TQ over 128 ONUs, 0.879 TQ with 4 TQ of fiber drift | `make test` (top_register, top_scale_128, top_rtt_drift) |
| codewords with up to 16 symbol errors | all corrected | all corrected | `make test` (us_fec_correct, us_fec_shortened) |
| miscorrection in 10,000 codewords of 17 to 24 errors | none | none, all 10,000 marked failed | `make test` (us_fec_miscorrect) |
| decode latency | fixed, under 80 cycles | 56 cycles | `make test` (us_fec_latency) |
| upstream efficiency, 64 ONUs, 1 ms cycle | at least 80% | 79.5% of the line rate times 27/31 (allocator build), not met | `make test` (dba_efficiency) |
| setup slack at 12.8 ns, slow corner, synthesis estimate | at least zero | +4.28 ns | `make synth` (outside CI) |
| line and branch coverage | 90% | 98.9% of lines and 98.7% of branches after exclusions (96.5% and 96.2% before) | `make coverage` (outside CI, see known issues) |
| mutants | every one killed | 24 of 25 killed, 1 proved equivalent | `make mutants` |
| FEC buffer bound and window non-overlap | proved | both proved by induction for the PCS and for placement; the MAC side checked to 24 cycles | `make formal` |

## Known issues

- The allocator and the per-LLID statistics were joined into the full build
  in this release. Until their top-level tests are in the list, the upstream
  efficiency target and the allocator's review cases (R2, R4, S3, S4 in
  `doc/design_review.rst`) are open.
- A burst whose end delimiter is lost and whose window closes two or more
  blocks after its last codeword is cut with a shortened last codeword's
  parity marked as data, so the decoder fails that codeword. Only a cut in or
  just after the fourth parity block finds the codeword from its parity
  headers.
- An intact end delimiter that ends 1 to 131 line bits after the window end
  plus `WIN_TOL` mostly ends the burst normally, with no `BURST_CUT` count,
  where the specification says the burst is cut there. Block kinds are right.
  This was seen in a probe run and has no committed test yet.
- Of the allocator's three mutants one is killed, one is proved equivalent
  and one is waived (`dv/mutants/waived.txt`).
- The decoder decodes every codeword of neighbouring bursts when
  `LASER_ON + SYNC_TIME + LASER_OFF + GUARD` is at least `WIN_TOL + 4` TQ
  (`doc/units.rst`, bat_us_fec). The register file keeps `SYNC_TIME` at 5 or
  more, so this holds whenever `LASER_OFF + GUARD` is at least twice
  `WIN_TOL`, as the specification requires of the host, but nothing checks
  the host's setting. Below it, some codewords are marked bad instead of
  decoded, never decoded wrongly.
- `dba_efficiency` fails: with 64 backlogged ONUs in a 1 ms cycle the
  payload is 79.5% of the line rate times 27/31, against 80%. The allocator
  places footprints over 99.6% of the upstream time, and the burst overheads,
  64B/66B coding and the whole frames that an ONU packs into each grant take
  the rest.
- `dba_rates` fails: the test still sets and checks its rates in 16-byte
  units, so with the 128-byte units of `LLID_CFG` its bounds on T(Mb) and on
  the bytes of a grant are eight times too low. Every LLID is served in all
  24 measured passes and carries the guarantee the test expects.
- `dba_time_wrap` fails: the LLIDs that the test keeps backlogged report an
  empty queue after each data burst, so by the allocation rules they are
  granted again only at their next poll, and two of the three get no grant
  from the pass over the wrap. The passes themselves run across the wrap.
- `make coverage` is not in CI. It reaches the 90% figures, but 5 of its 119
  cover points are never hit (listed in `doc/test_plan.rst`). Verilator 5.052
  has no separate branch coverage, so branches are the arms of each `if` and
  `case` that its line coverage records.
- The formal check of `bat_ds_mac`'s sideband rule is bounded at 24 cycles
  from reset, which is shorter than a maximum frame. Induction did not close.
- After the timing changes, `make synth-eq` (equivalence) and `make synth-sim`
  (gate-level simulation) were not rerun. `make pnr` (layout) is not provided,
  so hold time and the fast corner are unchecked.
- The equivalent mutant's proof (`dv/mutants/equivalent.txt`) was run once and
  is not rerun in CI.
- The first client frame after every sweep is discarded, even from a client
  that was reset at the same time.
- The time-wrap tests preset `localTime` through a testbench backdoor, because
  reaching 2^32 TQ from reset takes billions of cycles.
- `bat_disc` takes the missed-window report from the burst receiver but does
  not use it, because a missing REGISTER_ACK is found by its deadline.

## Build and test

The tools and the step each one runs are listed in `tools/README.rst`. The
test command, which CI runs through `.ci/run`, is:

    make lint elab test mutants formal

`make coverage`, `make model` (the Murphi models, which need the `rumur`
package), `make synth`, `make synth-eq` and `make synth-sim` run outside CI.
Build products go under `build/`. `JOBS` sets the number of parallel jobs and
defaults to the number of cores.

| target | what it does |
| --- | --- |
| `make lint` | Verilator `-Wall` and slang on the shipped build, Verible format check, and a Verilator read of each testbench of `dv/tests/tests.txt` (every distinct top and file list) with the options of the coverage build |
| `make elab` | synthesis reads the design and refuses latches, loops, undriven and multiply driven nets |
| `make test` | every test of `dv/tests/tests.txt` on the simulator with its fixed seeds; the runs of a testbench without a C model share one compile; tests in `dv/tests/known_fail.txt` are reported but do not fail the target |
| `make mutants` | the deliberate RTL faults of `dv/mutants/mutants.tsv`, each on a copy of the RTL |
| `make formal` | the SymbiYosys proofs in `formal/` |
| `make coverage` | the tests under Verilator with line and branch coverage and the cover points; each testbench is built once for all its tests and seeds |

We timed the CI targets once in one clone with `JOBS=8`, on a machine of 8
cores that others were using at the same time (load average 8 to 19), with
the Python environment already in place. `make lint elab test` took 3 minutes
40 seconds and `make mutants formal` 3 minutes 6 seconds, so the test command
takes about 7 minutes after the environment is set up. It was not timed on 2
cores.
