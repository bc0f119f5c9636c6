# Maceio-IPsec

Maceio-IPsec is a full-duplex inline IPsec ESP engine for a multi-tenant SmartNIC. It sits between a
100GbE MAC client and the host packet DMA. It encrypts what the host sends and decrypts and verifies
what arrives from the wire, with AES-GCM-128/256 and GMAC, in tunnel and transport mode over IPv4
and IPv6, with and without UDP encapsulation. It serves 64 tenants and 16,384 SAs on six shared
crypto lanes, all on one 425 MHz clock.

```
 host ingress ---> parser --+                                      +--> egress ---> network egress
                            |                                      |
 network ingress -> parser -+-> ingress writers ==> packet buffer ==+--> egress ---> host egress
                            |   and admission      4 x 64 KiB banks
                            v                        ||      ^
                       classifiers                   || read | write-back
                            |                        vv      |
                       SPI lookup             iSLIP crossbar  |
                            |                        ||      |
                            v                        vv      |
                    SA context cache --> scheduler --> dispatch --> six AES-GCM lanes
                     32 MSHRs             DRR, token    sequence,    with ESP framers
                            ^             buckets       replay           |
                            |                           pre-check        v
                    command manager                            commit and reorder
                            |                                            |
 AXI4 master <------ AXI master arbiter <-- statistics, lifetimes, events +
 AXI4-Lite   ------> registers
```

The design is described in `doc/architecture.rst`. What is seen at the ports and registers is
specified in `doc/interface.rst`, and `include/mcx_regs.h` is the C view of the registers and the
host memory records.

## Features

These work in the RTL and are exercised by the tests named in `doc/test_plan.rst`, at the top level and in
the units:

- Parsing of Ethernet with two VLAN tags, IPv4 with options and header checksum, IPv6 with
  extension headers, UDP port 4500 with the non-ESP marker, and ESP, one beat per cycle.
- Classification by sideband policy and tenant default, with the SA range checked before lookup.
- SPI lookup in two CRC-32 and CRC-32C hashed tables with cuckoo insertion beside lookups.
- A 1,024-line write-back SA context cache with 32 MSHRs, overflow lines, per-tenant caps and an
  old-context table for hitless SA_UPDATE and SA_DELETE.
- A 256 KiB shared packet buffer with per-tenant minimum and quota and a reserve per direction.
- Per-direction deficit round robin over 128 queues with per-tenant token buckets.
- Six AES-GCM lanes with ESP encapsulation and decapsulation, written in place.
- Outbound sequence numbers with leases, inbound ESN inference and anti-replay over a window of up
  to 1,024 packets, updated only at commit.
- Per-SA order restored at commit, every packet sent or counted under exactly one drop reason.
- The command ring (SA_ADD, SA_UPDATE, SA_DELETE, TENANT_SET, STATS_READ, FLUSH) with completions,
  lifetimes, counters, a coalescing event ring and MSI.

Open points, missed targets and checks not yet run are listed in `doc/known_issues.rst`.

## Measured results

Figures from the simulator at the top level, seed 1, with every SA cached and AES-256-GCM tunnel mode.
Throughput counts each frame with 24 bytes of wire overhead, over the steady window, while both directions
are offered 105 Gb/s at once.

| Result | Outbound | Inbound | Target | Measured by |
|---|---|---|---|---|
| 128-byte frames | 104.82 Gb/s | 104.61 Gb/s | 100 Gb/s each way | `make test TESTS=top_throughput_128` |
| 1,500-byte frames | 104.97 Gb/s | 104.96 Gb/s | 100 Gb/s each way | `make test TESTS=top_throughput_1500` |
| 9,216-byte frames | 103.99 Gb/s | 104.81 Gb/s | 100 Gb/s each way | `make test TESTS=top_throughput_9216` |
| IMIX (64, 594, 1,518 bytes, 7:4:1) | 104.66 Gb/s | 104.82 Gb/s | 100 Gb/s each way | `make test TESTS=top_throughput_imix` |
| 64-byte frames, outbound only | 99.78 Gb/s | | 90 Gb/s | `make test TESTS=top_throughput_64_out` |
| First output beat of a 1,500-byte outbound packet, idle engine | 94 cycles | | 96 cycles | `make test TESTS=top_latency_1500` |

| Target | Measured | Limit | Measured by |
|---|---|---|---|
| Weighted fairness, eight backlogged tenants (1:1:2:2:4:4:8:8) at 150 % offered load, network egress drained at 100 Gb/s, largest deviation from the weighted share in a 65,536-cycle window | 7,677 bytes (two windows) | one quantum plus 9,216 bytes (10,240 to 17,408) | `make test TESTS=top_fairness_weights_paced` |
| Isolation from a tenant offering three times its share and missing the cache on every packet: largest throughput loss of another tenant | 0.06 % | 2 % | `make test TESTS=top_isolation_thrash` |
| The same: largest rise of another tenant's 99th-percentile latency | 40 cycles | 256 cycles | `make test TESTS=top_isolation_thrash` |

With network egress never held, the engine carries the whole 150 Gb/s offered in the fairness test, so no
queue backs up and the test measures the offered mix (`top_fairness_weights`, a known issue).

| Check | Result | Measured by |
|---|---|---|
| Tests | 303 of 304 runs of 151 tests pass; `top_fairness_weights` fails as a listed known issue | `make test` |
| Coverage | 99.3 % of the RTL's lines and 98.0 % of its branches; 116 of 135 planned cover bins hit, 19 excused with their reasons | `make coverage` |
| Mutants | 30 deliberate one-line faults, every one caught by its test | `make mutants-ci` |
| Formal | buffer page and quota conservation and DRR progress (bound 28 slots) proved unbounded, commit order bounded to 14 cycles | `make formal` |
| Murphi | context protocol (9.0 million states) and dispatch-to-commit pipeline (0.47 million states) pass | `make model` |
| Synthesis | every unit top met 2,353 ps at the slow corner when last synthesized; the full design misses it by 20 ps on three paths across module borders (`doc/synthesis.rst`) | `make synth-units`, `make synth` |

## Building and testing

The test command is `make ci`, which runs lint, elaboration, every test, the mutants, the formal
proofs and coverage. CI runs it through `.ci/run`, which first installs the Python packages the test generators need (scapy and
cryptography, in a venv under `build/`).

| Target | What it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang on every shipped file list |
| `make elab` | synthesis reads every build and refuses latches, loops, undriven and multiply driven nets |
| `make test` | every test of `dv/*/tests.list` on its seeds, from a random start state, with assertions |
| `make mutants` | the deliberate one-line faults of `dv/mutants.tsv`, each against the test that must catch it |
| `make model` | the Murphi models of the context protocol and the commit pipeline (outside CI) |
| `make formal` | SymbiYosys proofs of commit order, DRR progress and buffer page conservation |
| `make coverage` | line and branch coverage of the RTL in Verilator and the test plan's cover points |
| `make synth`, `make synth-units` | synthesis and timing of the full design or of each unit (outside CI) |
| `make ci` | lint, elab, test, mutants, formal and coverage, as CI runs them |

The RTL file lists are `rtl/mcx_top.f` for the whole engine and `rtl/<unit>/<unit>.f` for each unit
(with `rtl/base.f` first). The simulator, synthesis and layout tools and their versions are described in
`tools/README.rst`.

## Layout

| Folder | Contents |
|---|---|
| `rtl/` | the RTL, one folder per unit, shared package `rtl/pkg`, interfaces `rtl/if`, primitives `rtl/common`, bound checkers `rtl/chk` |
| `dv/` | unit testbenches and the top-level testbench with its reference model, test lists, mutant table |
| `doc/` | specification, architecture, design review, test plan, models, known issues |
| `model/` | Murphi models |
| `include/` | C register header |
| `syn/` | synthesis constraints |
| `tools/` | wrappers of the simulator and synthesis tools |
