# Lambarene-D2D

Lambarene-D2D is a die-to-die adapter that tunnels four PCIe Gen5 x4
hierarchies between two dies over 16 lanes plus a spare at 16 GT/s. The same
SystemVerilog block, `lbn_d2d`, sits on both dies. It carries TLPs in 256-byte
flits with CRC-32 and go-back-N replay, keeps PCIe ordering per host, and
tracks 2,048 non-posted requests for completion timeout.

```
 host ports x4 -> ingress x4 -> ingress store x4 -> arbiter -> packer -> link TX -> TX FIFO -> PHY TX -> lanes
                  parse,        per-host banks,      DRR,       slots,    seq, CRC,   core to    stripe, idle,
                  firewall      class queues         credits    prefix    replay      word clk   parity, training

 lanes -> PHY RX -> RX FIFO -> link RX -> deframer -> egress x4 -> host ports x4
          align,    word clk   seq, ACK,  slots,      store, ordering,
          deskew,   to core    NAK        routing     port credits
          lane map, CRC

 completion tracker (512 entries per host), credit manager, host state manager,
 APB4 registers and the management channel sit beside the data path
```

## Features

- Four host ports per die, each a 256-bit TLP stream with separate header and
  data channels, valid/ready handshakes and per-class PCIe credits.
- P, NP and Cpl classification, malformed and poisoned TLP handling, a
  requester-ID and address-window firewall, Unsupported Request completions for
  dropped requests.
- Per-host ingress and egress stores with P/NP/Cpl rings, PCIe ordering with
  relaxed ordering and ID-based ordering.
- Deficit round robin across hosts with programmable weights and a starvation
  bound, cumulative link credits with per-host epochs, completion space
  reserved at NP grant.
- 256-byte flits of 16 slots with a 4-byte tunnel prefix per segment, 10-bit
  sequence numbers, a 64-flit replay buffer, zlib-compatible CRC-32.
- Word alignment, deskew up to 16 UI, spare-lane substitution and x8 degrade by
  in-band retrain.
- Completion tracker with tag remap (tags 256 to 767), timeout scan every
  960 ns and synthesized Completer Abort completions.
- Per-host bring-up, hot reset, quiesce and credit re-initialization, shadow
  configuration committed at a flit boundary, APB4 register file and remote
  register access through the flits.
- Build options that remove lane repair, the firewall, ID-based ordering and
  relaxed ordering (`rtl/lbn_d2d_*.f`).

## Layout

| Folder | Contents |
|---|---|
| `rtl/` | the design, one module per file, and its `.f` file lists |
| `dv/unit/` | unit testbenches |
| `dv/tb/` | the two-die top-level testbench, reference model and scoreboard |
| `dv/tests/cases/` | the top-level test list and the known failures |
| `doc/` | specification (`interface.rst`), architecture, design review, unit notes |
| `model/` | Rumur models of the replay and quiesce protocols |
| `syn/` | synthesis and layout configuration |
| `sw/` | C register header |

## Running

The test command is `make lint elab test`, which `.ci/run` calls after
installing its packages. It needs Verilator 5.052, slang, Yosys with
`read_slang` and zlib. `make perf` prints the throughput and latency figures.
`make model` runs the protocol models (Rumur), and `make synth` and `make pnr`
run the OpenROAD flow. These three run outside CI.

## Measured results

| Figure | Target | Measured | Make target |
|---|---|---|---|

## Known issues

| Issue | Reason |
|---|---|
