# Bilgewater-ACL

Bilgewater-ACL is the ingress route and ACL classifier of a 200 Gb/s DPU. It
admits one 1024-bit header beat per cycle at 360 MHz, parses it, looks it up
in a VRF-aware tree-bitmap LPM trie, two cuckoo exact-match tables and a
decision-graph ACL with rule buckets, resolves the action, picks an ECMP
member by highest-random-weight hashing, and returns the results in order.
Tables change hitlessly under traffic through a command queue with two table
versions, epoch commit and drain. Every table word carries SECDED.

## Block diagram

```
 s_hdr (AXI4-Stream, 1024 b)
    |
 [admit]--credits--+------------------------------------------+
    |              |                                          |
 [hdr_parse] 10    |     s_axi (AXI4, 128 b)                  |
    |              |          |                               |
 [key_build] 3     |      [update]--ops--> every table bank   |
    |              |          |  epoch, slots                 |
    +------------+-+----------+                               |
    |            |            |                               |
  [lpm] 34     [em]       [acl_walk] 32                       |
    |            |            |                               |
 [route_sel] 1 --+        [acl_bucket] 6                      |
    |                         |                               |
  [ecmp] 9                    |                               |
    |                         |                               |
 [resolve] 1 <----------------+                               |
    |                                                         |
 [result FIFO, 128] ------------------------------------------+
    |
 m_res (AXI4-Stream)

 [ecc]: initialization, scrubber, error log      s_axil --> [csr_stats], irq
```

Numbers are pipeline cycles. The latency from header acceptance to result is
60 cycles without backpressure.

## Features

- Parser for Ethernet II, 802.1Q and 802.1ad tags, IPv4 with options, IPv6
  with up to four extension headers, TCP, UDP, ICMP, ICMPv6 and VXLAN with its
  inner headers, with a valid bit on every field and a defined exception code
  for every malformed header.
- Per-port profiles for VRF (256), outer or inner key, ACL table and default
  actions. Toeplitz hash with a 40-byte programmable key and a symmetric
  option.
- LPM trie with a 16-bit direct first level and fifteen stride-8 tree-bitmap
  stages, one bank each.
- Host-route and flow-override exact-match tables, two-choice cuckoo with
  four-way buckets and a stash.
- Decision-graph ACL of eight quaternary, binary or hash levels and leaves of
  eight rules compared in parallel.
- ECMP by highest-random-weight hashing over up to 32 member entries.
- Hitless updates: two versions per table, copy-on-write, epoch commit and
  drain, copy-first EM moves.
- SECDED on every table word, background scrubber and error log.
- AXI4-Lite registers, 48-bit per-rule hit counters, exception and traffic
  counters.

## Repository

| Folder | Content |
|---|---|
| `rtl/` | SystemVerilog, one folder per unit, file list `rtl/bw_top.f` |
| `dv/` | Unit and top-level testbenches, test list, test inputs, Murphi models |
| `doc/` | Specification (`doc/interface.rst` and unit sections) and design review |
| `syn/` | Elaboration, synthesis and layout scripts |
| `sw/` | Register header for software |

## Building and testing

The test command used by CI is `bash .ci/run`. It installs its packages and
runs, in this order:

```
make lint    # Verilator -Wall and slang on the three shipped builds
make elab    # Yosys structural checks on the whole design
make test    # unit and top-level tests, closing with "N passed, N failed"
```

`make model` runs the Murphi models of the update protocol (outside CI).
`make synth` and `make pnr` run the implementation flow (outside CI).

The builds are selected with `+define+BW_CONFIG=BW_CFG_MIN`,
`BW_CFG_DEFAULT` (the default) or `BW_CFG_MAX`.

## Measured results

Figures are filled in from the make target that measured them.

| Figure | Target | Measured | Measured by |
|---|---|---|---|
| Latency, acceptance to result | at most 64 cycles | not yet measured | `make test` (top_latency) |
| Admission ratio with writes at one per 16 cycles | at least 15/16 | not yet measured | `make test` (top_throughput) |
| Initialization after reset | | 256 cycles by design | |

## Known issues

None listed yet.
