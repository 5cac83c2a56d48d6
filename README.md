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
`test_plan.rst` and `formal.rst`. The register header for software is
`sw/bat_olt_regs.h`.

## Builds

Two builds of `bat_olt` are defined by the parameters `DBA_EN` and
`STATS_EN`. This release holds the reduced build only (`rtl/bat_olt_min.f`,
both parameters zero). The allocator `bat_dba` and the per-LLID statistics
`bat_stats` are not written yet, so the host grant FIFO is the only source of
unicast grants and `bat_stats_port` keeps the port counters. Setting either
parameter stops elaboration with a message. CI lints, elaborates and tests the
reduced build only.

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
  latency of 56 cycles, shortened last codewords, corrections only on success.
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

| figure | target | measured | make target |
| --- | --- | --- | --- |
| downstream throughput, back-to-back 64 to 2,000-byte frames | at least 99.9% of the exact bound | see below | `make test` (top_ds_throughput, ds_throughput) |

(filled in from the final run)

## Known issues

(filled in)

## Build and test

The tools and the step each one runs are listed in `tools/README.rst`. The
test command, which CI runs through `.ci/run`, is:

    make lint elab test mutants formal
