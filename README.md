# Mountaintop-CONC

Mountaintop-CONC is the digital core of a radiation-tolerant trigger-data
concentrator for one calorimeter endcap module. Every 40 MHz bunch crossing it
takes twelve 32-bit input link words (48 trigger cells), aligns and calibrates
them, normalizes them to the module sum, encodes them to 16 latents with a
ternary-weight convolutional encoder and packs the result onto 1 to 13 output
links under a programmable table. It runs on one 520 MHz clock, 13 cycles per
crossing, and every frame leaves exactly 64 cycles after its strobe.

```
 s_link_data ─► link aligner ─► unpack + calibration ─► normalizer ─► convolution ─► dense + quantizer ─► packer ─► m_link_data
 (12 x 32)      32 offsets,      4 multipliers,          sum, 1/S,      8 filters      32 -> 16, scale,      field      (MAX_LINKS x 32)
                lock / loss      48 energies             48 fractions   3x3x3          shift, LW bits        table
                    ▲                                                                                          ▲
 s_link_strobe ─► time base: slot phase, token line (triplicated), crossing and orbit counters, fast commands ─┘
 s_fast_cmd
 i2c_scl/sda ──► configuration and radiation unit: I2C target, shadow and active configuration in
                 upset-hardened bits, commit at a programmed crossing, event and upset counters
```

## Features

- Encoder path end to end: charge-code expansion, 11-bit gains on four
  time-shared multipliers, module sum in carry-save form, a radix-4 reciprocal,
  48 fractions, 8 ternary 3x3x3 filters with ReLU, shift and saturation, a
  32-to-16 ternary dense layer with 4-bit scale, shift and latent width 3 to 9.
- Link aligner with all 32 bit offsets searched in parallel, a tag-follow rule
  that never locks on payload, lock within LOCK_N + 2 crossings and loss after
  LOSS_N failures. A bad link gives zero cells and a flagged frame from its
  first bad crossing.
- Time base with strobe error detection (missing, off-phase, doubled), a relock
  rule that never restarts the pipeline, crossing and orbit counters and
  fast commands at Hamming distance 4.
- Programmable packing table (header, crossing tag, mode, flags, module sum,
  record pointer, payload), idle and training words, 1 to MAX_LINKS links.
- Configuration over I2C in shadow copies, committed at a programmed crossing
  group by group as that crossing reaches each unit, with a validity check,
  rejection, cancel and writes held back during the window.
- Every configuration bit is a self-correcting three-copy cell, all control
  state is triplicated with voting and refresh, and the reset synchronizer is
  three voted chains. Corrected upsets are counted.
- Build parameters MAX_LINKS (4 to 14), ACC_W (14 to 24) and BUF_DEPTH (4 to
  16).

The specification is [doc/interface.rst](doc/interface.rst), the unit schedule
is in [doc/microarchitecture.rst](doc/microarchitecture.rst), the test flow in
[doc/verification.rst](doc/verification.rst) and the review of the plan in
[doc/design_review.rst](doc/design_review.rst). Software uses
[sw/include/mt_conc_regs.h](sw/include/mt_conc_regs.h).

## Running the checks

```
make lint test elab
```

`make lint` runs Verilator with -Wall and slang on the block at three parameter
sets, `make test` runs the block, unit, aligner and top-level testbenches, the
reference model's own tests and the register header check, and `make elab`
runs the synthesis lint (no latch, combinational loop, undriven or multiply
driven net). The commands of the team's simulator and synthesis tools are in
[tools/](tools/README.rst). Continuous integration runs `.ci/run`, which
installs the Python packages and calls the same targets.

A top-level test runs the testbench's stimulus once without the block, lets
the Python reference model (dv/model) compute every expected frame, and runs
again with the block, where the scoreboard compares every word of every frame
and the cycle in which it leaves.

## Measured results

| Result | Figure | Measured by |
|---|---|---|
| Latency, strobe to frame | 64 cycles (limit 65), the same for all 20,000 crossings | `make test` (top_encoder_long) |
| Encoder mode bit-exact to the model | 20,000 consecutive crossings, every word | `make test` (top_encoder_long) |
| Crossings processed | one frame per crossing, no dead time | `make test` (every top-level test) |

Timing at 520 MHz has not been measured on the whole block yet (see known
issues).

## Known issues

- The threshold-sum mode is not connected at the top yet. Its selector and
  payload buffer are built and pass their own testbenches, and the commit
  check rejects the mode until they are connected.
- No formal proofs, coverage measurement or upset injection campaign yet.
- The top-level testbench and the configuration unit's testbench run in the
  team's simulator only. Their Verilator builds (`dv/run_top_test.py --sim
  verilator`) were started but the C++ compile of the whole configuration bank
  grew past 23 GB and was stopped, so line and branch coverage in Verilator is
  not available yet. The other unit, block and aligner testbenches build and
  pass in Verilator.
- The register bank holds about 2.9 kbit per copy (728 two-bit weights among
  them), below the requirements' estimate of about 4 kbit, because the
  specification's fields add up to that.
