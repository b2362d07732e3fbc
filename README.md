# Goderich-DBF

Goderich-DBF is a 16-element return-link digital beamformer and channelizer
tile for a geostationary S-band payload, written in SystemVerilog for one
320 MHz clock on ASAP7. Sixteen 32 Msps element streams are split into 256
user sub-channels each, two beamformer pipes form 2,304 beamlet partial sums
per 4 us step, up to seven tiles add their sums along a cascade, and the last
tile multiplexes 2,048 feeder bins into a 256 Msps feeder stream.

```
 16 x AXIS 32 Msps                                             cascade in
      |                                                            |
 gdb_ingress -> gdb_pfb_a -> gdb_fft_a -> gdb_ctrn -> gdb_bfm -> gdb_csc -> cascade out
                                                                   |
                                        gdb_sw -> gdb_fft_s -> gdb_pfb_s -> feeder out
 gdb_cmd: AXI4-Lite registers, command ring, AXI4 table fetch, counters
```

The specification is in `doc/`: `datasheet.rst` (design), `arithmetic.rst`
(fixed-point behaviour), `interface.rst` (ports, registers, commands, tags)
and `design_review.rst` (review findings and the tests that cover them). The
register header is `sw/include/gdb_regs.h`.

## Repository

| Folder | Content |
|---|---|
| `rtl/` | package, common cells, one folder per unit, `gdb_top.sv`, `.f` file lists |
| `dv/model/` | C reference model of the fixed-point specification, called through DPI-C |
| `dv/py/` | double-precision NumPy model, prototype design, target measurements |
| `dv/tb/` | top-level testbench, with shared AXI models in `dv/tb/common/` |
| `dv/unit/` | unit testbenches |
| `dv/macros/` | simulation models of the ASAP7 memory macros |
| `dv/tests/cases/` | generated prototypes and scenarios |
| `syn/` | Yosys elaboration script |

## Running

The test command is

```
make venv && make lint test elab
```

`make venv` puts NumPy and SciPy into `build/venv`. `make lint` runs Verilator
`-Wall` and slang on the shipped build, `make test` runs every unit and
top-level test and prints the measured figures, and `make elab` reads the
design into Yosys and fails on a latch, a combinational loop, or an undriven
or multiply driven net. `bash .ci/run` does all of it from a clean clone.

## Features

## Measured results

## Known issues
