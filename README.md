# Pipersville-DMC

A memory controller with four AXI4 ports for one 72-bit channel of sectored
DRAM. Every request carries an 8-bit word mask, and the controller opens only
the sectors of a row that the mask selects and moves only the words it names.

```
 AXI x4 --> pv_port x4 --+--> pv_msk --> pv_que (read 64) --+
                         |                                  +--> pv_sch --> pv_phy --> DFI
                         +--------------> pv_que (write 48) +      ^
                         |                pv_wdp (48 lines)        |
                         |                             pv_bnk pv_act pv_bst pv_pwr
                         +<-- R -- pv_rdp (ECC, 128 lines) <-- read data -- pv_phy
 APB --> pv_reg
```

## Features

- Four AXI4 slave ports with 256-bit data, INCR and WRAP bursts of every
  length and size, narrow and unaligned transfers, per-ID ordering, and QoS
  at the port arbiters and as a scheduler class, with an age cap on both.
- One channel of 4 ranks x 16 banks, each row split into 8 sectors, with
  sector-exact activation and bursts of 1 to 8 beats.
- A budget of 32 sector activations per activation window, with a guard that
  keeps a wide ACT from starving behind narrow ones.
- Demand masks from ARUSER or the address, write masks from WSTRB and AWUSER.
- Read and write queues of 64 and 48 lines with write merging, read-after-write
  forwarding, read-modify-write for partial words and read coalescing.
- A 512-entry sector predictor indexed by the ARUSER signature, trained on
  follow-up misses through a 16-line history and decayed as lines leave it.
  Predicted words ride along only where the sectors are open or about to be.
- SECDED ECC on every beat, poison, scrub of corrected words, error logs and
  counters.
- Init, refresh with postponement, pull-in and a forced refresh that bounds
  every gap, idle power-down and self-refresh on a request and acknowledge
  handshake.
- APB4 registers for timing, modes, counters and interrupt. The C header is
  `sw/pv_regs.h`.
- Verilog-2005, written for one clock near 400 MHz on ASAP7, with a 1:4
  DFI-style PHY interface.

`doc/known_issues.rst` lists the missed timing targets and every other open
item.

The ports and registers are specified in `doc/interface.rst`, the
microarchitecture is described in `doc/design.rst`, and the design review
and its tests are in `doc/design_review.rst`.

## Running

The tools are Verilator 5.052, slang, Yosys with read_slang, and rumur for the
ordering models. `.ci/run` checks for them and runs `make ci`.

| command | what it does |
|---|---|
| `make ci` | lint, elab and tests side by side, then the mutants of the units whose tests pass, with one summary line |
| `make lint` | Verilator `-Wall` and slang on the shipped build |
| `make test` | unit and top-level tests under Verilator |
| `make elab` | Yosys elaboration checks for latches, loops and undriven nets |
| `make mutants` | every row of `dv/mutants/mutants.tsv`, each applied to a copy and run against its test |
| `make model` | Murphi models of the ordering rules, outside CI |
| `make synth` | ASAP7 synthesis of each unit in the OpenROAD flow and timing at both corners, outside CI |

## Measured results

| figure | target | measured | make target |
|---|---|---|---|
| sequential full-mask reads, four ports, one rank | at least 90% of 25.6 GB/s | 99.9% | `make test` (top_perf_seq_s1) |
| single-sector activation rate against full-row mode | at least 2x | 2.30x | `make test` (top_perf_act_s1) |
| one port alone, one-beat reads of a full line | at least 90% of 25.6 GB/s on the channel | 99.9% | `make test` (top_perf_one_port_s1) |
| idle row-hit read, AR to command on the DFI | at most 6 cycles | 6 cycles | `make test` (top_latency_s1) |
| last PHY beat to RVALID | at most 4 cycles | 4 cycles | `make test` (top_latency_s1) |
| last PHY beat to RVALID, two bursts ending in one DFI cycle | at most 4 cycles | 4 cycles | `make test` (top_latency_b2b_s1) |
| QoS class under contention, high-class port against low-class port | lower mean and maximum latency, every read within 4 x AGE_CAP (512 cycles) | mean 105.7 against 154.3 cycles, maximum 185 against 223 | `make test` (top_qos_class_s1) |
| clock at the slow ASAP7 corner, each unit on its own | 400 MHz | 9 of 12 units meet it. pv_bnk misses by 2,266 ps and pv_que by 52 ps, pv_sch did not finish and pv_top was not mapped whole | `make synth` |
