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
own voter. `make pnr` lays out every unit on its own at the WC and BC corners,
proves each routed netlist equal to the unit's RTL and counts the hardened
copies again (syn/README.rst, "Layout"). `make upsets` injects single flips
into the protected flops (a sample of 300, or every one with `UPSET_ALL=1`),
also inside relocks, fast commands, link loss, training and commits, and checks
that flips of 1,000 unprotected flops spoil no frame beyond the crossings that
the specification allows. `make gate-test` runs one top-level test on the
netlist of `make synth` from random flop values, and `make gate-xstart` runs it
from X and checks that every output is known from the second clock edge of
reset on. The commands of the team's simulator, synthesis, router and
equivalence tools are in [tools/](tools/README.rst).
`make coverage` runs every top-level case and the unit testbenches in
Verilator and reports line, branch and cover-point coverage of the RTL
(doc/verification.rst, "Coverage").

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
| Setup timing at 520 MHz, ASAP7 slow corner, synthesis | worst slack +125.4 ps (normalizer), no failing endpoint, 312,346 cells, 47,205 registers, 39,252 um² | `make synth` |
| Hardened copies in the synthesized netlist | 5,855 mt_dice_bit and 127 mt_tmr_reg instances, 24,168 flops, three per RTL bit | `make synth` |
| Netlist equal to the RTL | whole block proved | `make eqcheck` |
| Netlist against the model, from random flop values | mode_changes (seed 33), every mode: 25,907 frames and 60 I2C reads equal, in 7 min 35 s | `make gate-test` |
| Netlist outputs from an X start | every output known from the second clock edge after rst_n falls, in all 336,890 cycles, with the same frames and reads equal, in 7 min 26 s | `make gate-xstart` |
| Layout of every unit at 520 MHz, ASAP7 WC and BC corners | worst setup slack +82.6 ps at WC (normalizer) and +707.3 ps at BC, worst hold slack +49.1 ps at WC (packer) and +15.9 ps at BC (configuration unit), every net routed, no DRC violation, 12 of 12 units, 433,464 cells | `make pnr` |
| Routed unit netlists equal to their RTL | 12 of 12 proved | `make pnr` (`make eqcheck-pnr`) |
| Hardened copies in the routed netlists | 5,855 mt_dice_bit and 115 mt_tmr_reg instances, 24,060 flops, three per RTL bit | `make pnr` |
| Planted faults caught | 29 of 30 killed, 1 proved equivalent | `make mutants` |
| Line and branch coverage of the RTL, Verilator | 100.0% of lines and 99.7% of branches (target 90% each), over 32 passing top-level cases at the default parameters and MAX_LINKS 4, and 17 unit testbenches | `make coverage` (partial run, see known issues) |
| Functional cover points | 98 of 100 hit | `make coverage` (partial run) |
| Formal proofs | 12 proved, 2 bounded without a failure (payload buffer at 150 cycles, its record order at 30), and every copy flop of the 5,971 voted cells read only by its own voter; 6.3 minutes with 3 jobs | `make formal` |
| Single upsets on every protected flop, one at a time | 24,060 of 24,060 corrected and counted with no wrong word, missing frame or late recovery, in encoder_long and again in threshold_long (target 99.5%) | `make upsets UPSET_ALL=1` |
| Single upsets inside relocks, crossing resets, output link resets, link loss and commits, in the unit that handles each | 36 of 36 runs (six per test) corrected and counted, every frame and checked I2C read right (target 99.5%) | `make upsets` (`upsets-events`) |
| Upsets in 1,000 unprotected flops, wrong words only in the frames of the crossing in flight and the next | encoder_long: 84 runs with wrong words, all confined, 916 masked, no finding | `make upsets` (`upsets-unprotected`) |
| The same 1,000 unprotected flops in the threshold-sum mode, where the records of those two crossings may be spoiled wherever they leave and later records must arrive intact | threshold_long: 81 runs with wrong words, 65 confined by frames, 14 confined by records, 2 findings (below), 919 masked | `make upsets` (`upsets-unprotected`) |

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
- The block is laid out unit by unit and the units are not assembled. The
  reset synchronizer and the wires between units are not laid out, and each
  unit port is timed against a budget of 15% of the period on the far side
  (syn/README.rst, "Unit constraints"). Some ports have logic on both sides,
  such as the time base's event pulses and `tok_commit`, so a path across
  two units is bounded as a whole only by the synthesis timing of the block
  (+103.2 ps), not by a routed layout.
- Unit inputs are timed for hold from an ideal launch edge against the
  propagated clock and 50 ps of uncertainty, so every input is padded by
  about the clock insertion delay. The normalizer took about 7,200 hold
  buffers, most of which an assembled block with a balanced clock would not
  need.
- The RAM macro's Liberty has only a typical view, which synthesis uses at
  the slow corner and the layout at both WC and BC.
- A change to any RTL file synthesizes every unit again for `make pnr`
  (about 4 minutes for the configuration unit). Only a unit whose netlist
  changes is laid out again.
- `make coverage` did not run whole here. The machine was shared and loaded
  (load average 24 to 57 on 8 cores), and one top-level coverage build took
  about 42 minutes of wall time (7 of them in Verilator, the rest in clang++).
  The list has 12 parameter sets, so the whole target takes far more than
  10 minutes on such a machine. The figures above come from the default
  parameter set (34 cases) and MAX_LINKS 4 (5 cases). The 16 cases at MAX_LINKS 11 and 14, ACC_W 14 and 24
  and BUF_DEPTH 4 and 16 were not run, and neither was tb_mt_cfg_rad_modes,
  stopped in Verilator before the hardened cell was left out of unit builds.
- Seven cases fail in Verilator at the second clock edge on the
  synchronizer checker (`a_two_edges` of mt_sync_checker), because
  `$past` reaches back before time 0 into the random start state of the
  reset synchronizer: params 20 and best_choice_long 39 at MAX_LINKS 4, and
  mode_changes 33, threshold_link_loss 51, zero_sum 3, link_loss 4 and
  target_3564 8. Their scoreboards pass every frame and read. Their
  coverage data is left out of the figures, so `make coverage` fails until
  the checker is fixed.
- Cover points never hit in the passing runs: OUT_LINKS 1, and a commit
  rejected for its target (made only by target_3564, one of the failed
  cases). One branch is missed, the hold of the relock run counter at its top
  value in mt_time_base (99.7% of branches).
- The configuration unit's own testbench passes in Verilator, but its build
  takes 15 to 30 minutes of clang++ on one generated file, so `make test` runs
  it only in the team's simulator (`make vunit-tb_mt_cfg_rad` runs it in
  Verilator).
- The upset campaign injects only into idle I2C traffic in its shared runs.
  Relocks, fast commands, output link resets, link loss and commits are
  reached only by 36 runs inside events (six per test), which bound the
  failing share below 8% rather than show the 99.5% target, and whose draw put
  no injection into the packer's training count (`u_train_left`). No
  injection has produced a flagged frame, so that outcome class is checked
  only by the classifier's own tests.
- Upsets in unprotected flops: in threshold_long, 2 of 1,000 sampled flops
  spoil records beyond those of the crossing in flight and the next, so
  `make upsets-unprotected` fails. A flip of `u_threshold_sel.partial_reg[43]`
  at cycle 118,075 gives the record of crossing 1946 a cell count of 62 and
  garbles the records of crossings 1947 and 1948. A flip of
  `u_conv_engine.activation_reg[10]` at cycle 119,923, in a unit that
  threshold-sum frames do not use, changes the record tails that run on into
  the next frame in 11 frames (crossings 2090 to 2110). Details are in
  "Mountaintop-CONC verification", "Upset campaign". The encoder mode had no
  finding.
- The record check of the unprotected sample sees only the frames of the
  injection's own window (24 crossings). A record that is still queued when
  the window ends is compared on the part already sent, and the frames after
  the window are not judged for that injection.
- The unprotected-flop check covers a sample of 1,000 of the 23,853
  unprotected flops, in two tests, and leaves out the 74 flops of the RAM and
  synchronizer wrappers.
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
- The gate-level runs (`make gate-test`, `make gate-xstart`) take one test at
  the default parameters, with zero-delay cell models and without the unit
  checkers, which cannot bind to the flattened netlist. The port checker and
  the scoreboard are the only checks there.
- The top-level builds bind the hardened-cell checker to 19 sample cells of
  the configuration bank, not all 5,855, because checking every cell made the
  top-level run four times slower. Every cell kind is checked whole in
  tb_mt_dice_bit.
- No top-level test makes UPSET_CONFIG_COUNT or UPSET_CONTROL_COUNT count,
  because only a flip inside the block can. They are read as zero in
  event_counters and counted in the upset campaign (`make upsets`).
- The single-upset campaign (24,060 flops) ran before the aligner's captured
  words got their triplicated valid bits, so the 108 copy flops of those 12
  registers have not been injected yet.
- The register bank holds about 2.9 kbit per copy (728 two-bit weights among
  them), below the requirements' estimate of about 4 kbit, because the
  specification's fields add up to that.
