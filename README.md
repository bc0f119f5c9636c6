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

These work in the RTL and are exercised by the tests named in `doc/test_plan.rst`:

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

| Result | Figure | Target | Measured by |
|---|---|---|---|
| Outbound 1,500-byte first-beat latency, idle engine | see `doc/known_issues.rst` | 96 cycles | `make test TESTS=top_latency_1500` |

## Building and testing

The test command is `make ci`, which runs lint, elaboration, every test and the mutants. CI runs it
through `.ci/run`, which first installs the Python packages the test generators need (scapy and
cryptography, in a venv under `build/`).

| Target | What it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang on every shipped file list |
| `make elab` | synthesis reads every build and refuses latches, loops, undriven and multiply driven nets |
| `make test` | every test of `dv/*/tests.list` on its seeds, from a random start state, with assertions |
| `make mutants` | the deliberate one-line faults of `dv/mutants.tsv`, each against the test that must catch it |
| `make model` | the Murphi models of the context protocol and the commit pipeline (outside CI) |
| `make ci` | lint, elab, test and mutants, as CI runs them |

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
