# Greenlet-QDS

Greenlet-QDS is a radiation-tolerant quench predictor for up to eight
superconducting RF cavities, delivered as an IP block for a tunnel ASIC. It
reads the LLRF controller's probe, forward and reflected I/Q, turns every
window of eight samples into eight INT8 features per cavity, runs a dilated
INT8 temporal convolution network on a 256-MAC array, and drives triple-voted
toggling permits. A classical backstop checks every sample, and an arm monitor
decides whether the network may trip at all.

The block is hand-written Verilog-2005 with SystemVerilog checkers and
testbenches. The specification is [doc/interface.rst](doc/interface.rst).

```
            64-bit AXI4-Stream                      tm_time / tm_tick
                   |                                       |
              +---------+   samples   +------------+  +----------+
              | ingest  |------------>|  feature   |  | timebase |
              | checks, |             |  CORDIC,   |  +----------+
              | windows,|  trigger    |  decimate, |        |
              | trigger |----+        |  INT8 map  |        |
              +---------+    |        +------------+        |
                             |          |       |           |
                             |   per-sample    features     |
                             |          v       v           |
                             |   +----------+ +---------------------------+
                             |   | backstop | | network engine            |
                             |   +----------+ |  weight banks (2, SECDED) |
                             |          |     |  weight register set      |
                             +------------->  |  sequencer, history rings |
                                        |     |  256-MAC array, requant,  |
                                        |     |  head                     |
                                        |     +---------------------------+
                                        |           | scores
                                        v           v
       +-----------+  armed   +--------------------------------+
 APB ->| registers |--------->| decision x3 -> vote -> permit x3 |--> permit0/1/2
       | TMR config|<-------->| arm monitor (voted flag)         |--> permit_sum[2:0]
       +-----------+          +--------------------------------+
             |                           | trip records
             v                           v
            irq               +---------------------+
                              | post-mortem, 3 x    |--> 64-bit AXI4
                              | SECDED, DMA drain   |    write master
                              +---------------------+
```

## Features

- One 333 MHz clock, one asynchronous active-low reset with synchronized
  release.
- Builds of 1 to 8 cavities, 16 or 32 channels and 4 to 8 layers. File lists
  for the default (8, 32, 6), small (1, 16, 4) and large (8, 32, 8) builds are
  in `rtl/build_*.f`.
- Stream checks per cavity (gap, order, stale with per-cavity timers),
  resynchronization on the next window, disabled cavities dropped.
- Pipelined vectoring CORDIC, per-sample powers and dissipated-power residual,
  decimation by 8, INT8 mapping with round half to even and saturation counts.
- Two SECDED weight banks loaded over APB, a CRC-32 digest walk, a rotating
  double-buffered weight register set and an eight-lane requantizer.
- History rings in SECDED SRAM with dilated addressing, scrubbing and
  per-cavity refill counts.
- Triplicated decision path and arm monitor, voted 2-of-3, with each copy in a
  preserved instance.
- Post-mortem capture of 512 tick records with an AXI4 drain.

## Layout

| folder | contents |
|---|---|
| `rtl/` | RTL, include files under `rtl/include`, file lists `gq_top.f` and `build_*.f` |
| `dv/` | unit testbenches (`dv/unit`), top-level testbench (`dv/top`), bound checkers (`dv/checkers`), C reference model and envelope model (`dv/model`), proofs (`dv/formal`), mutation flow (`dv/mutants`), test inputs (`dv/tests/cases`) |
| `doc/` | specification, design review |
| `syn/` | elaboration checks, synthesis and layout configuration |
| `sw/` | C register header `gq_regs.h` |

## Running the tests

The test command is:

```
make lint test elab
```

`.ci/run` installs what it needs and runs that command. Other targets are
listed below with their state.

| target | state |
|---|---|
| `lint` | Verilator `-Wall` and slang on the three builds, checkers with slang |
| `test` | unit tests and top-level tests, see below |
| `elab` | Yosys reads each build and fails on latches, loops, undriven or multiply driven nets |
| `formal` | SymbiYosys proofs of the arm monitor and the voter |
| `mutants` | not built yet |
| `coverage` | not built yet |
| `synth`, `pnr` | not built yet |

## Measured results

To be filled from the runs named here.

## Known issues

To be filled.
