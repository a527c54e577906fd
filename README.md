# Manukau-HN

Manukau-HN is one directory home node slice of a 64-cluster coherent fabric.
It owns the lines whose slice bits match its `slice_id` strap, tracks every
cached copy of them in a sparse directory of 4,096 sets by 16 ways, serializes
requests per line in 64 transaction trackers, forwards data from an owner
straight to the requester, and reaches memory through one 256-bit AXI4 port.
The protocol is our own MESI with forwarding from the owner. The RTL is
Verilog-2005; the testbench is SystemVerilog with a C reference model over
DPI.

```
   request in    response in    data in
       |              |            |
  +----v--------------v------------v----+
  |              mesh port              |----> snoop, response and data out
  +----+--------------+------------+----+
       |              |            |
  +----v------+  +----v---------+  |   +----------------+
  | admission |->|   trackers   |<-+-->|  snoop engine  |
  | retry,QoS |  | CAM, chains, |      | list/broadcast |
  +----+------+  | victims      |      +-------^--------+
       |         +--+--------+--+              | jobs from D3
       | ops        |        |                 |
  +----v------------v--+     |          +------+---------+
  | directory pipeline |-----+--------->| line data      |
  | D0-D4, SECDED,     |  reads from D3 | buffer         |
  | sharer encoder     |     |          +------+---------+
  +--------------------+     |                 |
       +------------------+  +----v-----------------v--+
  APB->| RAS: registers,  |  |        memory port      |----> AXI4 master
  irq<-| logs, scrub,     |  +-------------------------+
       | flush, injection |  +-------------------------+
       +------------------+  | far-atomic engine: home |
                             | buffer, queues, ALU     |
                             +-------------------------+
```

The far-atomic engine sits beside admission, the trackers and the data
buffer. The RAS unit drives a lowest-priority op source of the directory and
reads its ECC events, admission's refusals and the memory port's errors.

## Features in this build

- Four credited mesh channels with flit pack and unpack (`mkh_mesh_port`).
- Admission with address, opcode and source checks, protocol retry with
  CreditGrant, two QoS classes with a high-class reservation and a low-class
  anti-starvation weight, both set over APB, and Evict completions with
  reserved queue space (`mkh_admit`).
- Trackers with a line address CAM, wait chains in arrival order, line locks,
  a queue per set for lookups that wait for a way or a victim tracker, so the
  oldest one gets the way that frees, and every flow of the specification for
  ReadShared, ReadUnique, Upgrade, WriteBack, Evict, ReadOnce, WritePartial
  and the atomics, including
  forwarding from the owner, the not-forwarded fallback, the was-evicting
  fix-up and read-error removal (`mkh_trk`).
- Victim engine: the two reserved victim trackers invalidate, recall and
  write back replaced directory entries and home-owned lines, and a freed
  victim tracker is reserved for the oldest tracker that bounced for lack of
  one (`mkh_victim_eng`).
- Directory pipeline of five stages on the RAM wrapper with same-set
  forwarding, busy-way claims, tree PLRU, SECDED on every entry with in-line
  correction, victim creation and the stated bounces (`mkh_dir`), and the
  sharer encoder with pointer overflow to counted broadcast and return to
  pointer mode (`mkh_sharer_enc`).
- Snoop engine with pointer fan-out, broadcast over every caching agent but
  one, list and broadcast turns, and ack counting (`mkh_snoop_eng`).
- Far-atomic engine: 32-line home buffer held in M, resident-line CAM probed
  by admission, per-line in-order queue on the tracker chain, operand rows,
  an ALU pipeline for SWAP, ADD, AND, OR, XOR, MIN, MAX, MINU and MAXU on 32
  and 64 bits and CAS on 32, 64 and 128 bits with same-word forwarding,
  fills from memory or a recalled owner, recall, merge of partial writes,
  least-recently-used replacement and the flush hook (`mkh_amo*`).
- RAS and configuration: APB registers of the register map, ECC, AXI error
  and request error logs, error injection into directory writes, scrub and
  flush sequencers and the interrupt (`mkh_ras`, `mkh_ras_seq`). The register
  header is `sw/mkh_home_regs.h`.
- Line data buffer with requester-byte merge (`mkh_dbuf`) and an AXI4 memory
  port with up to `MAX_RD` reads outstanding and per-line ordering
  (`mkh_mem_port`).

The documents are in `doc/`: the interface specification
(`doc/interface.rst`), the microarchitecture, the register map, the design
review table, the models, the formal proofs and the test plan. Which tool
runs each step is in `tools/README.rst`.

## Measured results

Measured by `make test` (performance tests, seed 1), in the run in which all
269 lines of `dv/regress.list` ran (266 pass, the 3 listed known
issues fail).

| Figure | Target | Default | Minimum set | Maximum set |
|---|---|---|---|---|
| Read-miss flit to ARVALID | at most 8 cycles | 5 | 5 | 5 |
| Dirty read to forward snoop | at most 6 cycles | 6 | 6 | 6 |
| Directory acceptance, clean evicts and upgrades, 20,000 cycles | at least 0.9 per cycle | 1.000 | 0.292 | 1.000 |
| AXI R busy, random read misses, 40-cycle memory | at least 90 % | 100 % | 25.4 % | 100 % |
| Atomic throughput, 64 agents adding to one resident line | at least 0.5 per cycle | 0.969 | not run | not run |

The minimum set has 16 trackers, 14 reads in flight and 256 directory
entries, and its two throughput figures are printed as information. The
atomic throughput test (`top_amo_throughput`) runs at the default set only.

Measured by `make coverage` (top-level tests at the default set, Verilator):
RTL lines 2,108 of 2,110 (99.9 %), branches 1,042 of
1,044 (99.8 %), and 250 of the 251 cover bins that are not excluded, against
a goal of 90 %. The bin not hit then (a SnpInv to an agent with a WriteBack
outstanding) is reached by `top_writeback_snoop_inv`, added after that run.
The steps of `make coverage` run one by one on a later tree, with that test
and without `top_err_count_saturate` (a known issue), measured 2,106 of 2,110
lines, 1,042 of 1,044 branches and all 251 bins (see the test plan). The
exclusions and their reasons are in `dv/coverage_exclusions.tsv`.

Measured by `make synth` (full default size, ASAP7 slow corner, RVT, 2.5 ns
clock, constraints in `syn/mkh_home.sdc`): 287,017 cells, 42,556 registers
and 1,106 register-file macros in 293,186 square microns. Worst setup slack
is -112.5 ps with 76 failing endpoints (total -1,746 ps), so the 400 MHz
target is missed; see the known issues. The layout estimate of the same run
is +15.1 ps.

Measured by `make pnr` (32 trackers, 512 sets, 30 reads, on the RTL before
the last memory port and op arbiter change): the netlist of
`make synth-pnr` meets the clock with +45.3 ps (layout estimate +15.8 ps),
and the layout routes every net with no router violation, 239,683 standard
cells and 158 register-file macros, 177,116 square microns of die at
37.6 % utilization. Worst setup and hold slack are +307.5 and +25.7 ps at the
slow corner and +787.9 and +11.4 ps at the fast corner. `make equiv-pnr`
proved the routed netlist equal to the RTL, and `make gates-pnr`
(`top_flows`) and `make gates-pnr-reset` (`top_reset_only` from unknown
state) passed on the synthesized netlist.

## Known issues

- Full-size synthesis misses the 2.5 ns clock by 112.5 ps (76 endpoints,
  `make synth`) after three rounds of RTL fixes. The failing paths are the
  far-atomic ALU's forwarded lane into its commit register, where synthesis
  builds the 64-bit sum as a ripple chain because its own layout estimate
  shows the time (`make synth-unit UNIT=mkh_amo_exec` meets with 71.3 ps),
  the trackers' line locks through the chain head into the atomic issue pick
  and into the directory op grant, and one memory port error register. For
  the same reason, small RTL changes elsewhere move the worst slack and the
  failing set from run to run.
- On the current RTL `make pnr` misses hold at the fast corner by 5.9 ps at
  one endpoint, after routing with no violation and +225.6 ps setup slack at
  the slow corner. The router's hold repair works to a zero margin, and no
  run with a margin has been made yet.
- The far-atomic engine's jobs (fills, copies, merges) run one at a time,
  which costs latency under many misses.
- Review rows TR-2 and TR-4 are fixed without a directed test of their exact
  cases.
- At the minimum parameter set the directory acceptance (0.292 per cycle) and
  AXI R busy (25.4 %) figures are below the targets, which are met at the
  default and maximum sets.
- `make model-pipeline` does not finish within its five-minute limit (12
  minutes on the shared machine) since home-owned entries and the clear pass
  were added to the pipeline model, and the five-minute runs of both models
  leave out parts of the atomic flows (see "Protocol and pipeline models").
- The directory pipeline's slot-allocation proof is bounded at depth 18 and
  does not reach victim creation; the sharer encoder's proof is complete. No
  formal proof covers the far-atomic engine or the RAS unit, whose
  properties run only as assertions in simulation.
- ECC count saturation, two errors in one directory row, and an event in the
  same cycle as a clearing write are not tested (see the test plan).

## Running

The test command, which `.ci/run` calls:

```
make ci
```

It runs `make lint` (Verilator `-Wall` and slang at the default, minimum and
maximum parameter sets), `make test` (every line of `dv/regress.list`: the
directory and far-atomic exec unit tests and the top-level tests, each at
the three sets because the corners change widths, pointer overflow and
counted mode, and a few random tests at more seeds), `make elab` (latches,
loops, undriven and multiply driven nets at the three sets), `make mutants`
(the deliberate one-line faults of `dv/mutants/table.tsv` against their
tests), `make coverage` and `make formal` (the SymbiYosys proofs and their
simulation bench). Outside CI, `make model` runs the two Murphi models
(Debian package `rumur`), `make synth` the full-size synthesis and `make pnr`
the layout at the reduced size, with `make equiv-pnr`, `make gates-pnr` and
`make gates-pnr-reset` after it. The simulator, synthesis and elaboration
commands are in `tools/`.

| Parameter | Default | Minimum set | Maximum set |
|---|---|---|---|
| `NUM_CA` caching agents | 64 | 8 | 256 |
| `NUM_IO` I/O agents | 16 | 1 | 16 |
| `NUM_PTRS` pointers per entry | 4 | 1 | 8 |
| `NUM_TRK` trackers | 64 | 16 | 128 |
| `NUM_SETS` directory sets | 4,096 | 64 | 4,096 |
| `NUM_WAYS` directory ways | 16 | 4 | 16 |
| `MAX_RD` reads outstanding | 48 | 14 | 126 |
