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
                        +----v-----------------v--+
                        |        memory port      |----> AXI4 master
                        +-------------------------+
```

## Features in this build

- Four credited mesh channels with flit pack and unpack (`mkh_mesh_port`).
- Admission with address, opcode and source checks, protocol retry with
  CreditGrant, two QoS classes with a high-class reservation and a low-class
  anti-starvation weight, and Evict completions with reserved queue space
  (`mkh_admit`).
- Trackers with a line address CAM, wait chains in arrival order, line locks,
  and every flow of the specification for ReadShared, ReadUnique, Upgrade,
  WriteBack, Evict, ReadOnce and WritePartial, including forwarding from the
  owner, the not-forwarded fallback, the was-evicting fix-up and read-error
  removal (`mkh_trk`).
- Victim engine: the two reserved victim trackers invalidate, recall and write
  back replaced directory entries, and a freed victim tracker is reserved for
  the oldest tracker that bounced for lack of one (`mkh_victim_eng`).
- Directory pipeline of five stages on the RAM wrapper with same-set
  forwarding, busy-way claims, tree PLRU, SECDED on every entry with in-line
  correction, victim creation and the stated bounces (`mkh_dir`), and the
  sharer encoder with pointer overflow to counted broadcast and return to
  pointer mode (`mkh_sharer_enc`).
- Snoop engine with pointer fan-out, broadcast over every caching agent but
  one, list and broadcast turns, and ack counting (`mkh_snoop_eng`).
- Line data buffer with requester-byte merge (`mkh_dbuf`) and an AXI4 memory
  port with up to `MAX_RD` reads outstanding and per-line ordering
  (`mkh_mem_port`).

The documents are in `doc/`: the interface specification
(`doc/interface.rst`), the microarchitecture, the register map, the design
review table, the models, the formal proofs and the test plan. The register
header is `sw/mkh_home_regs.h`. Which tool runs each step is in
`tools/README.rst`.

## Measured results

Measured by `make test` (top-level performance tests, seed 1). The same run
passed all 146 lines that `dv/regress.list` held before the far-atomic tests
were added.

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

Measured by `make synth-unit UNIT=mkh_amo` (far-atomic engine with its home
buffer, default size, same corner and clock): 53,487 cells, 9,862 registers
and 8 register-file macros, worst setup slack +43.5 ps with no failing
endpoint.

Measured by `make synth` (full default size, ASAP7 slow corner, RVT, 2.5 ns
clock, constraints in `syn/mkh_home.sdc`): 200,534 cells, 29,980 registers
and 550 register-file macros in 178,031 square microns. Worst setup slack is
-172.4 ps with 161 failing endpoints (total -9,042 ps), so the 400 MHz target
is missed; see the known issues. At the layout parameter set (32 trackers,
512 sets) synthesis meets 2.5 ns with +143.8 ps.

## Known issues

- The far-atomic engine's flush hook is tied off until the RAS unit drives
  it, so flushing a home buffer line is not tested.
- Mutant M46 (the issue pick's round-robin start) survives and is listed in
  `dv/mutants/open.tsv`. It looks equivalent, but no proof has been written.
- `top_req_err_log` fails when the far-atomic agents are in the testbench:
  its refused AtomicAlu outside the slice gets the Comp with the
  request-error status and log code 0 that the specification gives, but the
  agent does not expect a refusal of an atomic that is well formed.
- A home buffer replacement has no place in the victim trackers'
  oldest-first order. While misses keep every freed victim tracker reserved,
  the replacement is refused again and again, and the atomic that needs the
  line has no completion bound.
- A fill that waits for a free home buffer line has no reservation of the
  line that its replacement frees, so another fill can take it and the wait
  has no stated bound. The engine's jobs (fills, copies, merges) also run one
  at a time, which costs latency, not correctness, under many misses.
- The RAS and configuration unit is not built. Every APB access completes with
  PSLVERR, `irq` stays low, QoS settings hold their reset values, and scrub,
  flush, error logs and error injection are absent.
- A request bounced on a fully busy set has no reservation of the freed way,
  so it can lose it to newer misses repeatedly and has no stated completion
  bound.
- At the minimum parameter set the directory acceptance (0.292 per cycle) and
  AXI R busy (25.4 %) figures are below the targets, which are met at the
  default and maximum sets.
- Full-size synthesis misses the 2.5 ns clock by 172.4 ps (161 endpoints)
  after two rounds of RTL fixes. The worst paths run from the memory port's
  read buffer into the data buffer's pending counters, and from the request
  buffer through admission into the tracker entries.
- The layout (`make pnr`, 32 trackers and 512 sets) does not finish detailed
  routing: it stops at about 6,200 router violations, most of them at signal
  pins of the 128x64 register-file abstract that sit 24 nm from a wide power
  rail. Equivalence of a routed netlist and gate-level simulation were
  therefore not run.
- The directory pipeline's slot-allocation proof is bounded at depth 18 and
  does not reach victim creation; the sharer encoder's proof is complete.
- Mutant M18 (an unused default in the victim engine) survives every test,
  and its equivalence proof rests on a directory property proved only to
  depth 22. Two other survivors are waived with their reasons.
- Line and branch coverage is not collected yet.
- `make model-pipeline` does not finish within its five-minute limit on the
  shared build machine since home-owned entries and the clear pass were added
  to the pipeline model (see "Protocol and pipeline models", Running the
  models).

## Running

The test command, which `.ci/run` calls:

```
make ci
```

It runs `make lint` (Verilator `-Wall` and slang at the default, minimum and
maximum parameter sets), `make test` (the 8 directory unit tests and the 39
top-level tests, every one at all three sets because the corners change
widths, pointer overflow and counted mode; `dir_random` adds a second seed
at the default and minimum sets, and three random tests run again at the
minimum set with other seeds; 146 runs listed in `dv/regress.list`), `make elab`
(latches, loops, undriven and multiply driven nets at the three sets) and
`make mutants` (deliberate one-line faults of `dv/mutants/table.tsv` against
their tests). Outside CI, `make model` runs the two Murphi models (Debian
package `rumur`), `make formal` the SymbiYosys proofs and their simulation
bench, `make synth` the full-size synthesis and `make pnr` the layout at the
reduced size. The simulator, synthesis and elaboration commands are
in `tools/flow.mk`.

| Parameter | Default | Minimum set | Maximum set |
|---|---|---|---|
| `NUM_CA` caching agents | 64 | 8 | 256 |
| `NUM_IO` I/O agents | 16 | 1 | 16 |
| `NUM_PTRS` pointers per entry | 4 | 1 | 8 |
| `NUM_TRK` trackers | 64 | 16 | 128 |
| `NUM_SETS` directory sets | 4,096 | 64 | 4,096 |
| `NUM_WAYS` directory ways | 16 | 4 | 16 |
| `MAX_RD` reads outstanding | 48 | 14 | 126 |
