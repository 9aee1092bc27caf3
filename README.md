# Mountaintop-CONC

Mountaintop-CONC is the digital core of a radiation-tolerant trigger-data
concentrator for one calorimeter endcap module. Every 40 MHz bunch crossing it
takes twelve 32-bit input link words (48 trigger cells), aligns and calibrates
them, normalizes them to the module sum, encodes them to 16 latents with a
ternary-weight convolutional encoder, or runs one of four selection
algorithms, and packs the result onto 1 to 13 output links under a
programmable table. It runs on one 520 MHz clock, 13 cycles per
crossing, and every frame leaves exactly 64 cycles after its strobe.

```
 s_link_data ─► link aligner ─► unpack + calibration ─┬─► normalizer ─► convolution ─► dense + quantizer ──┐
 (12 x 32)      32 offsets,      4 multipliers,       │   sum, 1/S,      8 filters      32 -> 16, scale,    │
                lock / loss      48 energies          │   48 fractions   3x3x3          shift, LW bits      │
                                                      ├─► threshold-sum selector ─► payload buffer (RAM) ──┤
                                                      └─► best-choice sorter, 2x2 sums, raw codes ─────────┤
                                                                                                           ▼
 s_link_strobe ─► time base: slot phase, token line (triplicated),                             packer ─► m_link_data
 s_fast_cmd       crossing and orbit counters, fast commands                                   field table (MAX_LINKS x 32)
 i2c_scl/sda ──► configuration and radiation unit: I2C target, shadow and active configuration in
                 upset-hardened bits, commit at a programmed crossing, event and upset counters
```

## Features

- Five modes on every crossing, chosen by a register at a commit crossing
  with no dead time: the encoder, threshold-sum, best-choice (top N of 48, N
  up to 16), super-trigger-cell sums with the position of the largest cell,
  and the repeater of the 48 raw codes.
- Encoder path: charge-code expansion, 11-bit gains on four time-shared
  multipliers, module sum in carry-save form, a radix-4 reciprocal, 48
  fractions, 8 ternary 3x3x3 filters with ReLU, shift and saturation, a
  32-to-16 ternary dense layer with 4-bit scale, shift and latent width 3 to 9.
- Threshold-sum records with their own crossing, count and flags, 48-bit map
  and energy codes, packed without gaps and queued in an elastic buffer of
  BUF_DEPTH x P bits in a 1R1W RAM. A record that does not fit is cut at a
  cell boundary with a flag, no crossing is dropped, and a record pointer in
  every frame resynchronizes the back end.
- Best-choice ranks from parallel comparisons, four cells a cycle over the
  slot, ties to the lower address.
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
[doc/verification.rst](doc/verification.rst), synthesis in
[syn/README.rst](syn/README.rst) and the review of the plan in
[doc/design_review.rst](doc/design_review.rst). Software uses
[sw/include/mt_conc_regs.h](sw/include/mt_conc_regs.h).

## Running the checks

```
make lint test elab mutants
```

`make lint` runs Verilator with -Wall and slang on the block at three parameter
sets. `make test` runs the block, unit, aligner and top-level testbenches with
every unit's assertions bound (two top-level tests also in Verilator), two
planted checker bugs that must fail, the reference model's own tests, the
encoder's checks against an integer ONNX graph and a floating-point network,
and the register header check. `make elab` runs the synthesis lint (no latch,
combinational loop, undriven or multiply driven net). `make mutants` applies
each of the 30 planted faults of dv/mutants/table.tsv to a copy of the RTL and
runs the test that must catch it. `make synth` synthesizes the whole block for
ASAP7 at the slow corner and 520 MHz, times it by unit and counts the copies of
every hardened cell, `make eqcheck` proves the netlist equal to the RTL, and
`make formal` runs the SymbiYosys proofs of doc/verification.rst, "Formal
proofs", and checks that every copy flop of a voted cell is read only by its
own voter. `make upsets`
injects single flips into the protected flops (a sample of 300, or every one
with `UPSET_ALL=1`) and classifies each run. The commands of the team's
simulator, synthesis and equivalence tools are in [tools/](tools/README.rst).
Continuous integration runs `.ci/run`, which installs the packages and calls
lint, test, elab and mutants. `make synth`, `make eqcheck`, `make formal`,
`make upsets` and `make encoder-accuracy` run outside it.

A top-level test runs the testbench's stimulus once without the block, lets
the Python reference model (dv/model) compute every expected frame, and runs
again with the block, where the scoreboard compares every word of every frame
and the cycle in which it leaves.

## Measured results

| Result | Figure | Measured by |
|---|---|---|
| Latency, strobe to frame | 64 cycles (limit 65), the same for every frame in every mode | `make test` (top_encoder_long, top_threshold_long, top_best_choice_long, top_stc_long, top_repeater_long) |
| Every mode bit-exact to the model | over 20,000 consecutive crossings each, every word of every frame | `make test` (the same five tests) |
| Threshold-sum, Poisson occupancy at 90% of P | no truncated crossing at P = 103, 199 and 391 bits (target fewer than 1 in 1,000) | `make test` (top_threshold_poisson) |
| Encoder sums against an integer ONNX graph (onnxruntime) | equal on 26,689 crossings in 13 weight settings | `make test` (encoder_onnx) |
| Latents within 1 LSB of a floating-point network | 99.33% of 160,000 latents from 10,000 synthetic showers at latent width 5 (target 99%) | `make encoder-accuracy` |
| Setup timing at 520 MHz, ASAP7 slow corner, synthesis | worst slack +103.2 ps (normalizer), no failing endpoint, 313,602 cells, 47,098 registers, 39,414 um² | `make synth` |
| Hardened copies in the synthesized netlist | 5,855 mt_dice_bit and 115 mt_tmr_reg instances, 24,060 flops, three per RTL bit | `make synth` |
| Netlist equal to the RTL | whole block proved | `make eqcheck` |
| Planted faults caught | 29 of 30 killed, 1 proved equivalent | `make mutants` |
| Formal proofs | 12 proved, 2 bounded without a failure (payload buffer at 150 cycles, its record order at 30), and every copy flop of the 5,971 voted cells read only by its own voter; 6.3 minutes with 3 jobs | `make formal` |
| Single upsets on every protected flop, one at a time | 24,060 of 24,060 corrected and counted with no wrong word, missing frame or late recovery, in encoder_long and again in threshold_long (target 99.5%) | `make upsets UPSET_ALL=1` |

The accuracy settings (seeded random ternary weights, shifts and scales set
from the range of sums on calibration showers) are described in
doc/verification.rst, "Encoder checks". Synthesis builds for 85% of the period
to leave room for layout, while the constraints keep the 1923 ps clock (see
syn/README.rst).

## Known issues

- The encoder accuracy target is met at latent widths 3 to 5 only. At widths
  6 to 9 the share of latents within 1 LSB of the floating-point network is
  94.2%, 81.4%, 66.9% and 56.9% (`make encoder-accuracy`). Nearly all of the
  error comes from the 8-bit fractions of the normalizer, which the
  requirements fix: fed the normalizer's own fractions, the floating-point
  network agrees to 100% at width 5.
- Timing is measured only by synthesis before layout. `make pnr` (placement,
  routing, both corners, hold) is not built, and the RAM macro's Liberty has
  only a typical view, which synthesis uses at the slow corner.
- Line and branch coverage is not measured yet. The top-level testbench
  builds and runs in Verilator (`make test` runs encoder_long and commit_live
  there), which coverage needs.
- The configuration unit's own testbench passes in Verilator, but its build
  takes 15 to 30 minutes of clang++ on one generated file, so `make test` runs
  it only in the team's simulator (`make vunit-tb_mt_cfg_rad` runs it in
  Verilator).
- The upset campaign injects only into idle I2C traffic in its shared runs,
  no fast command or relock fell inside an injection window, and no injection
  produced a flagged frame, so that outcome class is checked only by the
  classifier's own tests.
- The payload buffer's order proof (`make formal`, payload_buffer_order) is
  bounded at 30 cycles, which covers the first frame after reset that carries
  record bits. It does not fill the buffer or wrap the RAM rows, which would
  take about 150 cycles. Without a bound, ABC's PDR ran 24 minutes without an
  answer, and ABC's BMC reached 40 cycles in 17 minutes, because every frame
  makes the solver line up the symbolic shifts of the append path, the RAM and
  the fetch window again. Closing it needs helper invariants that place the
  chosen bit at each stage of the buffer. Full and wrapped queues are checked
  in order only by the buffer's concurrent twin in the unit tests. The proof
  also leaves out the address map bits, whose cut the solver could not close.
- The single-flip argument relies on the `mismatch` outputs of the voted cells
  feeding nothing but the upset counters, which is read from the RTL by hand
  and not checked by the voter script.
- The top-level builds bind the hardened-cell checker to 19 sample cells of
  the configuration bank, not all 5,855, because checking every cell made the
  top-level run four times slower. Every cell kind is checked whole in
  tb_mt_dice_bit.
- After reset, or a crossing without a strobe, a steady input word with its
  marker set and tag 1 qualifies once or twice, so a link with LOCK_N 1 or 2
  can lock on such a pattern (specification, "Qualifying offsets"). The reset
  value of LOCK_N is 3.
- The write-enable flop in front of the RAM macro (mt_ram_macro) has no reset,
  because the RAM wrapper has no reset port. It follows the wrapper's write
  enable on every edge, so only a write on the first edge after power-up can
  be stray, and it lands in a row that is written before it is read.
- The register bank holds about 2.9 kbit per copy (728 two-bit weights among
  them), below the requirements' estimate of about 4 kbit, because the
  specification's fields add up to that.
