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
 s_link_strobe ─► time base: slot phase, token line (triplicated),                    packer, frame CRC ─► m_link_data
 s_fast_cmd       crossing and orbit counters, fast commands                          field table, self-check (MAX_LINKS x 32)
 i2c_scl/sda ──► configuration and radiation unit: I2C target, shadow and active configuration in
                 upset-hardened bits, commit at a programmed crossing, event, frame and upset counters
```

This is version 1.5 of the block: every feature of the first release and
all five items of the requirements' later work, encoder topology B (mode 5),
the automatic mode choice by occupancy (modes 6 and 7), the output frame CRC
with error counters, the per-crossing upset report in the frame, and the
pattern generator and snapshot buffer for in-situ test. Version 1.5 did not
get every sign-off run that earlier versions had: the known issues at the
end list each run that was not made on the present RTL, each target that the
block misses with its best figure and the reason, and each weakness that is
known.

## Features

- Eight modes on every crossing, chosen by a register at a commit crossing
  with no dead time: the encoder in two topologies, threshold-sum,
  best-choice (top N of 48, N up to 16), super-trigger-cell sums with the
  position of the largest cell, the repeater of the 48 raw codes, and the
  automatic choice in either topology.
- Automatic mode choice (modes 6 and 7): every crossing on its own leaves as
  its own whole threshold-sum record when at most AUTO_MAX_CELLS cells are
  selected, and as the latents of topology A (mode 6) or B (mode 7)
  otherwise, in one frame of the table's size at the same latency, never cut
  for room and never queued. The frame's mode field names the payload (6 for
  a record, 0 or 5 for latents), one registered choice drives the payload,
  mode field and record pointer together, and a record that an upset leaves
  inconsistent or too long goes out as its header alone with the truncation
  flag.
- Encoder path: charge-code expansion, 11-bit gains on four time-shared
  multipliers, module sum in carry-save form, a radix-4 reciprocal, 48
  fractions, 8 ternary 3x3x3 filters with ReLU, shift and saturation, a
  32-to-16 ternary dense layer with 4-bit scale, shift and latent width 3 to 9.
- Encoder topology B (mode 5) on the same weight bits and the same adder
  trees: 4 filters of 3x3x3 and a 16-to-16 dense layer, both with 4-bit
  signed weights, each weight taken as two radix-4 Booth digits. The trees
  are exact for any input, and every sum is clamped to ACC_W in both
  topologies. The conv and dense engines keep their own hardened copy of the
  topology, so a commit of mode and weights changes both on one crossing.
- Threshold-sum records with their own crossing, count and flags, 48-bit map
  and energy codes, packed without gaps and queued in an elastic buffer of
  BUF_DEPTH x P bits in a 1R1W RAM. A record that does not fit is cut at a
  cell boundary with a flag, no crossing is dropped, and a record pointer in
  every frame resynchronizes the back end.
- Best-choice ranks from parallel comparisons, four cells a cycle over the
  slot, ties to the lower address.
- Link aligner with all 32 bit offsets searched in parallel and a tag-follow
  rule that counts only words captured with a strobe. It locks to an offset
  only after three crossings in a row that this offset leads with no other
  offset tying it or at a run of two or more. A copy of the header in the
  payload that follows like the true one holds the link unlocked and flagged,
  and a copy wins a search only where the header fails on two crossings
  within three in a row, however the copy follows. A locked link drops its
  lock when another offset follows beside it for seven crossings. Lock within
  max(LOCK_N, 3) + 2 crossings when no other offset keeps pace, and loss after
  LOSS_N failures. A bad link gives zero cells and a flagged frame from its
  first bad crossing.
- Time base with strobe error detection (missing, off-phase, doubled), a relock
  rule that never restarts the pipeline, crossing and orbit counters and
  fast commands at Hamming distance 4.
- Programmable packing table (header, crossing tag, mode, flags, module sum,
  record pointer, payload, frame CRC, upset report), idle and training
  words, 1 to MAX_LINKS links.
- Frame CRC (CRC-16, polynomial 0x1021, initial value 0xFFFF) of every data
  frame over its enabled links, in a half word that the table places, so
  that the back end sees a frame spoiled after it was assembled. An output
  self-check computes it again from the output register with its own XOR
  trees and counts every frame that fails.
- Five 16-bit saturating frame counters: data frames sent with the link
  error, zero-sum, truncation and strobe error flags, and self-check
  mismatches, each with a clear bit and a high byte latched by the read of
  its low byte.
- Configuration over I2C in shadow copies, committed at a programmed crossing
  group by group as that crossing reaches each unit, with a validity check,
  rejection, cancel and writes held back during the window. Every commit has
  a specified outcome, also on training frames and on the first data frame
  after them.
- Every configuration bit is a self-correcting three-copy cell, all control
  state is triplicated with voting and refresh, and the reset synchronizer is
  three voted chains. Corrected upsets are counted.
- Per-crossing upset report: a 4-bit field that the table places, one bit
  per region of the hardened state (configuration bits, time base and reset
  synchronizer, link aligner, and the buffer, packer and configuration
  unit's own control state). Each data frame reports the regions that had a
  corrected mismatch since the previous data frame, so every mismatch cycle
  shows in exactly one data frame, training frames pass theirs on, and the
  frame CRC covers the report. The reset synchronizer's chains are not
  reported or counted in the two cycles after a release, where they may
  disagree without an upset.
- Pattern generator for in-situ test: 16 stored crossings of twelve link
  words with a parity bit per word, replayed on any chosen input links as
  entry n mod PATTERN_LENGTH of crossing n, at a programmable bit slip and
  with the header written or as stored. Entries are read two crossings ahead
  and checked against the crossing number at every capture, so a crossing
  reset off the wrap or a word that fails its parity reaches the back end as
  a flagged link, counted in GEN_ERROR_COUNT. The pattern group takes effect
  at a commit with the timing of doc/interface.rst ("Commit of the pattern
  group"), and a link whose source or slip changes relocks on the new stream.
- Snapshot buffer: 16 consecutive crossings of the captured input words or of
  the output frames as sent, around a trigger written over I2C, a crossing
  number, a link that does not deliver, or a frame flag or self-check
  failure, with up to 15 entries after the trigger, read back through a
  window of the register map once the run has stopped.
- Build parameters MAX_LINKS (4 to 14), ACC_W (14 to 24) and BUF_DEPTH (4 to
  16).

The specification is [doc/interface.rst](doc/interface.rst), the unit schedule
is in [doc/microarchitecture.rst](doc/microarchitecture.rst), the test flow in
[doc/verification.rst](doc/verification.rst), synthesis in
[syn/README.rst](syn/README.rst) and the review of the plan in
[doc/design_review.rst](doc/design_review.rst). Software uses
[sw/include/mt_conc_regs.h](sw/include/mt_conc_regs.h).

## Changes in version 1.5

- The pattern generator (mt_pattern_gen) beside the link aligner and the
  snapshot buffer (mt_snapshot) beside the packer, each with its memory
  behind the new one-port RAM wrapper mt_ram_1rw (the platform's one-port
  128 x 64 macro when mapped), the pattern group (PATTERN_SOURCE,
  PATTERN_LENGTH, PATTERN_SLIP, PATTERN_HEADER) and the snapshot settings in
  hardened cells, the pattern window at 0x0800 and the snapshot window at
  0x1000 with refusals judged in the cycle of the memory port,
  GEN_ERROR_COUNT, PATTERN_STATUS, the snapshot's control and status
  registers, REVISION 6 and the register header. The aligner gains a select
  per link at its capture, the generator's failure bits and a restart per
  link. Specified in doc/interface.rst ("Pattern generator", "Snapshot
  buffer", and the register tables), reviewed in design review rows 22 to 28.
- The payload buffer counts each record's map in a cycle of its own at
  position 58 (mt_record_check), ahead of the automatic modes' select, and
  uses that count for the queued records of the threshold-sum mode too: a
  record whose map count, count field and length disagree is cut to the
  smallest and flagged ("Radiation hardening"). The selector's record now
  leaves in two parts (body at 57, header at 58).
- The payload buffer's RAM macro is placed by syn/macro_place.tcl at the
  core's right edge with its pins facing the cells, with an 8 um halo, so
  the buffer lays out clean (syn/README.rst).
- The reset synchronizer's settle window is specified by the mismatch cycle,
  and the report enable's effect exactly. The model accepts upsets in the
  first cycles after reset as specified, and the upset campaign checks which
  counter counted each protected flip.
- The top-level coverage build compiles at -O2, the voter check reads each
  distinct cell netlist once, report_once moved to `make formal-slow`, and a
  deliberate test bug's run stops once its named check has fired.
- New top-level cases report_settle_window, threshold_map_flip, the cases of
  the pattern generator and snapshot buffer (seeds 301 to 314, with
  snapshot_truncation and upset_pattern at 311), the unit testbenches
  tb_mt_pattern_gen and tb_mt_snapshot, the block testbench tb_mt_ram_1rw,
  the deliberate test bugs queued_map_unchecked, parity_unchecked,
  prediction_unchecked and snapshot_post_overrun, the proofs snapshot_stop
  and prediction_check, cover points of the generator and the snapshot, and
  generator commits and snapshot runs drawn in the soak tests.
- A slot in which the generator does not own the pattern memory stages zero
  words, and the reference model predicts them, so links are switched to the
  generator and back while enabled (pattern_live_switch, pattern_live_slip,
  pattern_live_all). An unmapped byte of the pattern window is never
  refused.
- The eleven 20,000-crossing runs left `make test` for `make regress`, at the
  defaults, and so did the voter check at the small and large sets. The
  runner prints each top-level case's processor time by step, and `make
  test` writes that of the other tests to build/cpu_times.txt.

## Changes in version 1.4

- Field kind 8, the upset report, with its table entry at 0x0134, the
  overlap and link rules of the table check, the report stages of the
  configuration unit, the accumulator in the packer and REVISION 5,
  specified in doc/interface.rst ("Upset report", "Radiation hardening")
  and in the register header. A change of the report's entry empties the
  threshold-sum queue like any table change.
- Two voted settle flops per chain of the reset synchronizer hold its
  mismatch off in reset and for two cycles after the voted release, in the
  report and in UPSET_CONTROL_COUNT (design review, row 21).
- The containment rule: a single flip in a protected cell now changes its
  region's report bit, the CRC of the frames that carry it and the upset
  counters, and nothing else (design review, row 19).
- The reference model takes the testbench's injections as `upset` records
  of the stimulus file and gives each frame its report and CRC, and counts
  them. The testbench flips cells of all four regions from its random
  generator, checks every data frame's report against the specification's
  windows, and draws the report field in the random tables, walks and soak
  tests. 11 new top-level cases, two planted bugs, six cover points, proofs
  of the report's window and of the containment miter, six mutants, the
  upset campaign under the new rule, and layout of the two changed units.

## Running the checks

```
make lint test elab coverage formal mutants
```

`make lint` runs Verilator with -Wall and slang on the block at three parameter
sets. `make test` runs every case of dv/tests/cases/top_tests.txt once (test,
seed and build parameters) and the block, unit and aligner testbenches once,
all with every unit's assertions bound. The cases at the defaults run in
Verilator with line, branch and cover-point coverage, and the few cases at
the small and large lint sets (a repeater case and the clamp case of encoder
topology B at each, `crc_out_links` at the large set, and `auto_boundary`,
`auto_limit_commits`, `crc_self_check` and `report_reset_start` at the small
set) run in the team's simulator. Cases that never
run the encoder leave its weights at reset in bring-up (doc/verification.rst,
"Bring-up"). `make test` also runs fourteen planted test bugs that must fail (one a listed known failure), the
reference model's own tests, the encoder's checks against an integer ONNX
graph and a floating-point network, and the register header check. The
testbenches run in Verilator with coverage, except the configuration unit's
two, which run in the team's simulator. `make coverage` merges the coverage
data of those runs and reports line, branch and cover-point coverage of the
RTL against 90% for every file (doc/verification.rst, "Coverage"). On a tree
where `make test` has not run, it runs the Verilator runs itself. `make elab`
runs the synthesis lint (no latch, combinational loop, undriven or multiply
driven net). `make formal` runs the SymbiYosys proofs of doc/verification.rst,
"Formal proofs", and checks at the default parameters (`make regress` at the
small and large lint sets as well) that every copy
flop of a voted cell is read only by its own voter and that every mismatch
output reaches only the upset counters and the report stages. `make mutants` applies each of the 70
planted faults of dv/mutants/table.tsv to a copy of the RTL and runs the test
that must catch it. Continuous integration runs `.ci/run`, which installs the
packages, runs these six targets and prints its wall time and CPU time. It
must finish within 90 minutes on two cores (doc/verification.rst,
"Continuous integration" and "Budget").

`make regress` runs what left CI, before every sign-off: the top-level cases
of dv/tests/cases/regress_tests.txt, which hold the 20,000-crossing runs of
every mode and upset_pattern at the defaults, repeats of cases of `make test`
at the small and large lint sets and a repeater case in a build of MAX_LINKS
11 (no spare link), every soak case, and the voter check at the small and
large sets, two at a time. It writes the count and the
commit to build/regress/summary.txt (doc/verification.rst, "Where the tests
run").
`make soak` runs the randomized soak tests at every seed and
parameter set of dv/tests/cases/soak_tests.txt alone, and `make test` runs
each soak test at one seed (doc/verification.rst, "Soak tests"). `make formal-slow` runs the proof that
the packer's frame CRC field equals its XOR trees over the frame as it
leaves (about 16 minutes), outside CI, and report_once, whose property
report_commit proves in `make formal` on a wider set of traces. `make formal-long` runs the bound of the payload buffer's record
order that fills the queue and wraps the RAM, which takes hours and is not in
CI either (known issues). The sign-off targets run
outside CI as well. `make synth` synthesizes
the whole block for ASAP7 at the slow corner and 520 MHz, times it by unit and
counts the copies of every hardened cell, and `make eqcheck` proves that
netlist equal to the RTL. `make pnr` lays out every unit on its own at the WC
and BC corners, proves each routed netlist equal to the unit's RTL and counts
the hardened copies again (syn/README.rst, "Layout"). `make gate-test` runs one
top-level test on the netlist of `make synth` from random flop values, and
`make gate-xstart` runs it from X and checks that every output is known from
the second clock edge of reset on. `make upsets` injects single flips into the
protected flops (a sample of 300, or every one with `UPSET_ALL=1`), also inside
relocks, fast commands, link loss, training and commits, where it flips every
flop of the registers that handle the event, and checks that flips of 1,000
unprotected flops spoil nothing beyond what the specification allows.
`make encoder-accuracy` compares the latents of both encoder topologies with a
floating-point network at every latent width. The commands of the team's simulator, synthesis, router and
equivalence tools are in [tools/](tools/README.rst).

A top-level test runs the testbench's stimulus once without the block, lets
the Python reference model (dv/model) compute every expected frame, and runs
again with the block, where the scoreboard compares every word of every frame
and the cycle in which it leaves.

## Measured results

Each row gives a target of the requirements, what was measured against it,
and the make target that measured it. Figures from outside CI
name the commit they were taken on, and were taken on a machine that other
jobs kept busy. The RTL of commit b279488 differs from that of main only in
the line breaks of one assignment (commit b7705a8).

| Target | Measured | Measured by |
|---|---|---|
| Every crossing processed in every mode over 20,000 consecutive crossings | every frame of 20,000 crossings in each of the eight modes equal to the model, word for word. In mode 6 (AUTO_MAX_CELLS 22, P 223) 9,775 record frames (48.9%) and 10,225 latents frames, in mode 7 (AUTO_MAX_CELLS 16, P 181) 10,319 record frames (51.6%) and 9,681 latents frames, against at least a third of each, and more than 20,000 crossings with the frame CRC on, in four tables, with a link lost and found in each | `make regress` (encoder_long_1, encoder_b_long_81, threshold_long_40, best_choice_long_27, stc_long_28, repeater_long_29, auto_long_161, auto_b_long_162, crc_long_189; in `make test` up to version 1.4) |
| Latency at most 5 crossings (65 cycles), identical after every reset and realignment | 64 cycles for every frame of every top-level test, including resets in mid-traffic, relocks, link loss and relock of every input link, and both kinds of frame of modes 6 and 7 | `make test` (the scoreboard checks the cycle of every frame) |
| Latents bit-exact to the model | every latent of every frame of every encoder test, in both topologies | `make test` |
| Encoder sums checked by an integer ONNX graph in onnxruntime | topology A equal on 26,689 crossings in 13 weight settings; topology B (ConvInteger and MatMulInteger with 4-bit weights, sums clamped to ACC_W) equal on 30,795 crossings in 15 settings (all -8, all +7, alternating signs, random sets) at ACC_W 16 and again at 14, where conv and dense sums reach the clamp on both sides | `make test` (encoder_onnx) |
| At least 99% of latents within 1 LSB of a floating-point network on synthetic showers | topology A: 99.33% at latent width 5 (and at 3 and 4), 94.2% to 56.9% at widths 6 to 9. Topology B: 99.98% at width 3 and 99.73% at 4, 97.81% at the default width 5 and 91.7% to 65.2% at widths 6 to 9. Both miss at the wider widths, B also at 5 (known issues) | `make encoder-accuracy` (`make test` checks width 5: encoder_accuracy for A, encoder_accuracy_b for B, a listed known failure) |
| Threshold-sum at 90% of P with Poisson occupancy: fewer than 1 in 1,000 crossings truncated | no truncated crossing at P = 103, 199 and 391 bits, and at MAX_LINKS 4 and 14 | `make test` (top_threshold_poisson_43), `make regress` (its runs at the small and large sets, seeds 44 and 45) |
| Corner cases: 48 cells at the maximum code, module sum of zero, a link lost mid-run, a crossing reset off the wrap, new weights under traffic | each bit-exact to the model (max_code, max_code_modes, zero_sum, link_loss, link_each, threshold_link_loss, crossing_reset_off_wrap, commit_live), each again in topology B (encoder_b_max_code, encoder_b_zero_sum, encoder_b_link_loss, encoder_b_crossing_reset, encoder_b_commit_live), and in modes 6 and 7 (auto_max_code with the record of all 48 cells, auto_zero_sum with empty records and the zero-sum flag, auto_link_loss, auto_crossing_reset, auto_out_link_reset with training, and auto_commits with new weights between 6 and 7) | `make test` |
| A good link never reaches the back end as a plausible wrong one: a copy of the header in the payload wins no search unless the header fails on two crossings within three | a header copy 4 bits below the word boundary in a cell's charge code, following on every crossing like the header: the links stay unlocked with zero cells and the link error flag on every frame while both follow, also when the header fails on one crossing of the search (its marker cleared on the first, second or a later counted crossing, at boundaries 4 to 31 with links 0 and 7 at 21 and 24, at LOCK_N 1, 3 and 7, after an input link reset and after a loss), then lock at the boundary and deliver the cells as sent once the copy breaks, with TAG_MISMATCH_COUNT 0 (lock_copy_error); the same when the copy misses the first counted crossing of a search or a crossing deep in a saturated tie and the header fails one or two crossings later, at LOCK_N 1, 2 and 3, after reset, an input link reset, a loss and on a link restarted onto stored generator words (lock_copy_miss); a link locked on a copy before its headers start drops the lock on the headers' seventh qualifying crossing and stays flagged while both follow (lock_copy_early); a good lock drops on the seventh crossing of a copy's run, from the deserializer and from stored generator entries (lock_copy_follower); lock_copy and lock_copy_pattern on the same rule; in the aligner testbench the header error at positions 0 to 8 of searches started by reset, an input link reset and a loss, a copy that misses one crossing or starts late beside one header error in searches after reset, an input link reset, a loss and a follower drop at LOCK_N 1 to 7, the early copy, two header failures in three crossings (the rule's stated limit) and the lock bound at every LOCK_N; in the 12-link testbench a header error and a missed copy crossing on every link; in the generator testbench a stored copy that misses one crossing after a switch and a slip change; each case checks cells and flags itself beside the model, and each new case failed on the RTL before the rule last changed. The lock rule proved against a model of the specification that keeps the last quiet crossing's leader (link_lock, link_lock_steady: three quiet crossings led by the lock offset before a lock, the drop beside a rival run of 7, runs cleared on every drop; it fails on a copy of the RTL without the same-leader test), and 25 mutants on its new lines (M75 to M99) killed | `make test` (top_lock_copy_341 to top_lock_copy_miss_346, tb_aligner, tb_mt_link_aligner, tb_mt_pattern_gen, test-model), `make formal` (link_lock), `make mutants` |
| Automatic mode choice at its limit, its table check and its commits | occupancy one below, at and one above AUTO_MAX_CELLS at the limits 0 and 48 (13 links) and 7 (4 links), each frame of the right kind; every new table rule refused with its CHECK_STATUS bit (mode, flags or payload field off, 16 x LW > P, 69 + 7 x AUTO_MAX_CELLS > P, each limit 49 to 63); commits between 6 or 7 and each other mode both ways with records queued where threshold-sum is left, and the limit changed under traffic; all bit-exact to the model and checked against the specification by the tests themselves | `make test` (auto_boundary_163, auto_boundary_164_small, auto_refused_165, auto_commits_135, auto_limit_commits_136 and _137_small) |
| An upset of the automatic modes' record reaches the back end flagged | a count and length that disagree, a map bit flipped in the selector's record register after its count was taken, and a record longer than P after a flipped choice, each leave as the record's header alone with the frame's truncation flag, and the first and last fail under their planted bugs (auto_disagree_uncut, auto_cut_unflagged); a flipped bit of the mode value gives a code that the mode never sends | `make test` (auto_upset_disagree_131, auto_upset_map_134, auto_upset_long_132, auto_upset_mode_field_133, the planted bugs) |
| Output frame CRC: CRC-16 (0x1021, initial value 0xFFFF) of every data frame over its enabled links, with the field's bits as 0 | the model's bitwise CRC equal to binascii.crc_hqx on random frames at every OUT_LINKS from 1 to 14 and on the specification's worked frame; the scoreboard's own CRC check passed every data frame with the field on, beside the word-for-word compare with the model: 16,203 frames with the field at bit 0, in a high half word and in the last half word of the last link (crc_positions), 53,933 at every OUT_LINKS in both halves (crc_out_links, and 70,311 at 14 links), 44,677 in all eight modes with 855 and 4,105 record frames of modes 6 and 7 (crc_modes), training frames between data frames with no CRC (crc_training), the field off (crc_disabled), commits that move the field and change OUT_LINKS under traffic (crc_commits), and 26,456 in a run of 20,000 crossings at 64 cycles (crc_long); overlapping, outside and off-half-word CRC fields refused with CHECK_STATUS bits 2, 3 and 5 (crc_refused) | `make test` (test-model, top_crc_positions_181, top_crc_out_links_182 and _183_large, top_crc_modes_184, top_crc_training_185, top_crc_disabled_186, top_crc_commits_187, top_crc_refused_188), `make regress` (crc_long_189) |
| Frame counters and the output self-check | each flag counter equal to the model and to the test's own count over link loss, zero sums, truncation and the three strobe errors, with the flags field on and off (frame_counts, frame_counts_trunc); low-then-high reads whole while each counter passes a multiple of 256, and the high byte alone as specified (frame_counter_whole); each clear bit alone, and held clears that meet a count at slot phase 3 and take it (frame_counter_clears); every counter 0 after a reset in mid-traffic and in the first cycle after it (frame_counter_reset); output register flips: 27 of 46 counted, exactly those in data frames with the field on made by cycle S + 2, none in training frames, with the field off or above OUT_LINKS, each flipped frame failing the back end's CRC (crc_self_check, also at 4 links); saturation at 65,535 and a clear in the cycle of an event in the block testbench and a proof; the planted bug self_check_unqualified fails crc_self_check | `make test` (top_frame_counts_171, _trunc_172, top_frame_counter_whole_173, _clears_174, _reset_176, top_crc_self_check_175 and _177_small, tb_mt_event_counters, the planted bug), `make formal` (frame_counters) |
| Per-crossing upset report: each region's bit in exactly the data frame whose window holds the mismatch, carried over training, covered by the CRC, nothing reported at a clean reset release | every data frame's report equal to the model's and to the testbench's own check of the specification's windows, with flips drawn from 21 cells of the four regions and two more synchronizer flops by name: each region 8, 7 and 6 cycles before a strobe, the first two in that frame and the third in the next (report_capture_edges); two and four regions in one window and one cycle (report_two_regions); flips in the windows of training frames reported in the first data frame after them (report_training); the field disabled, with every frame as without the flips and the flips counted (report_disabled); a synchronizer chain an edge late at a release, with nothing reported and UPSET_CONTROL_COUNT 0 (report_sync_late); the first data frames after a random start report nothing (report_reset_start, also at 4 links); the counters after 24 cycles of one to four regions (report_counts); chain mismatches in the settle window neither reported nor counted, one just after it reported and counted, and a first settle flop counted twice, in and after the window (report_settle_window); the table check with the report over every other field and past the links (report_table_check), the REPORT_FIELD register and REVISION 5 (i2c_report_field); both planted bugs (report_wrong_region, report_lost_in_training) fail their cases; the report's window, its appearance in exactly one data frame and the containment miter proved on the packer | `make test` (top_report_capture_edges_201, _two_regions_202, _training_203, _disabled_204, _sync_late_205, _reset_start_206 and _208_small, _counts_207, _settle_window_209, top_report_table_check_190, top_i2c_report_field_191, top_report_modes_192, the planted bugs), `make formal` (report_window, report_commit, report_contain, voter_readers), `make formal-slow` (report_once) |
| Pattern generator and snapshot buffer (version 1.5) | every frame and every I2C read byte equal to the model: every PATTERN_LENGTH with slips 0, 1, 8 and 31, the header written and as stored (pattern_lengths); generator and deserializer links mixed (pattern_mix); sources, slips and the length switched by commits under traffic (pattern_switch); crossing resets on and off the wrap and a missing strobe (pattern_crossing_reset); flipped bits of the pattern memory flagged on every replay (pattern_parity); refused accesses at the cycles where ownership changes, and unmapped window bytes that read 0, ignore writes and leave PATTERN_STATUS bit 1 clear with and without the generator (pattern_refused); both snapshot sources with every trigger kind they allow, refused arms, SNAPSHOT_POST 0 and 15, stops and arming again (snapshot_triggers); output frames triggered by the truncation flag (snapshot_truncation); a manual trigger in the cycle an input entry ends, taken by the next entry (snapshot_trigger_end); the self-test as a user runs it (pattern_self_test); enabled links switched to the generator and back through each relock, at slip 0 and at random slips, the header replaced and as stored, on two to four links and on all twelve, with the link error flag from T + 1 to T + max(LOCK_N, 3) + 1 and each frame's flag and LINK_LOCKED read from T + 1 on against the lock rule rerun over the stored stream by the tests, one GEN_ERROR_COUNT per hand-over and LINK_LOCKED clear on T + 2 checked by the tests themselves (pattern_live_switch, pattern_live_slip, pattern_live_all). The deliberate test bugs parity_unchecked, prediction_unchecked and snapshot_post_overrun fail their cases. The 20,000-crossing runs with the generator on every link and the frame CRC on, in modes 0 and 1 (pattern_long_encoder, pattern_long_threshold), passed in the simulator on commit ea19352 and in Verilator on the lists' branch of commit 55efdcb. Unit testbenches of the generator (with the aligner), the snapshot buffer and the one-port RAM; six mutants on the lines changed since version 1.4 killed; the soak tests draw generator commits and snapshot runs, and all twelve soak cases passed in the team's simulator | `make test` (top_pattern_lengths_301 to top_pattern_self_test_308, top_pattern_live_switch_311 to top_snapshot_trigger_end_314, top_snapshot_truncation_311, tb_mt_pattern_gen, tb_mt_snapshot, tb_mt_ram_1rw, the deliberate test bugs), `make regress` (pattern_long_encoder_309, pattern_long_threshold_310), `make soak`, `make mutants` (M60 to M65) |
| Build parameters tested across their range | the defaults (MAX_LINKS 13, ACC_W 16, BUF_DEPTH 12) and both ends of every range together (MAX_LINKS 4, ACC_W 14, BUF_DEPTH 4 and MAX_LINKS 14, ACC_W 24, BUF_DEPTH 16), and MAX_LINKS 11 for the repeater | `make test` (the defaults, repeater and encoder_b_clamp at the small and large sets, auto_boundary and auto_limit_commits at the small set), `make regress` (params, best_choice_long, repeater_long, mode_changes, max_code_modes, the threshold-sum tests, check_ranges, the two record upset cases, and auto_long, auto_b_long, auto_boundary, auto_commits and the two automatic upset cases at the small and large sets, repeater at MAX_LINKS 11) |
| At least 99.5% of single-upset runs without an unflagged wrong word, recovered within 2 crossings | On the RTL of the aligner's quiet count kept per leader (commit b279488), the whole protected list in upset_pattern (seed 311): 25,599 of 25,599 flops corrected (every copy flop of the 5,979 mt_dice_bit and 182 mt_tmr_reg cells and the reset synchronizer's 12 flops, the aligner's 3,996 among them), in 867 s with three jobs on a machine loaded to about 5 to 17, counted in their own counter and reported in their own region and frame, with every other bit right. On the RTL of version 1.5 before it (commit 55efdcb, whose RTL differs from that of a297184 only in the pattern generator's equivalent staging), with the upset report and frame CRC fields on: all 25,491 protected flops (every copy flop of the 5,979 mt_dice_bit and 158 mt_tmr_reg cells and the reset synchronizer's 12 flops) corrected, counted in their own counter and reported in their own region's bit of the data frame that the specification names, with every other bit of every frame equal to the model's, in upset_pattern (seed 311, the pattern generator on four to eight links and the snapshot armed on the output frames) and in encoder_long (seed 2); a sample of 300 the same way in threshold_long (8), auto_long (1) and encoder_b_long (4). The single runs, the runs inside events and the event-handling registers are of version 1.4 (commit 9af84ea: 24 of 24 in commit_live, 36 of 36 random runs, 2,028 of 2,028). Three jobs per target, on a machine loaded to 16 to 52 | `make upsets-campaign` (`make upsets-protected` with UPSET_ALL=1 or the sample) |
| An upset in an unprotected flop spoils at most the current and next crossing, and a flip of the output register is detected by the frame CRC | On the RTL of version 1.4 (commit 9af84ea): 977 sampled flops in encoder_long (seed 8; 890 masked, 87 confined) and in threshold_long (seed 8; 907 masked, 40 confined by frames, 30 by records), no finding; every one of the 416 output register bits in each: 209 and 208 detected (the frame's CRC fails), 179 and 179 confined to the frames of the crossing in flight and the next, 28 and 29 masked, no finding. The flop of the earlier finding alone at its cycle: confined. The 10-flop datapath check: 35 of 80 runs changed the output, passed | `make upsets-campaign` (`make upsets-unprotected`, `make upsets-datapath`) |
| 90% of lines and of branches of the RTL, per file and for the block, and every cover point of the test plan | 647 of 647 lines (100%) and 532 of 533 branches (99.8%) of the block (mt_link_lock 33 of 33 lines and 38 of 38 branches), every file at 100% of its lines and at least 98.2% of its branches (mt_snapshot, 55 of 56), 223 of 224 cover points of the test plan (the generator's lengths, slips, header and link mixes, each snapshot source with each trigger kind, POST 0 and 15, stops, a full ring cut, refused arms and window accesses, parity and prediction failures among them) and 22 of 22 checker cover points, with the output frames' self-check trigger a listed known miss, 30 exclusions with their reasons, over the top-level cases at the defaults and the testbenches of `make test`, in an eight-core `.ci/run` of commit e19c5b4 (clean clone, empty HOME) | `make coverage` |
| Verilator -Wall and slang clean on every shipped build, every waiver with a reason | no warning at the defaults and at the small and large sets outside the waivers in the RTL, each with its reason beside it, in 430 s in the eight-core CI run of commit 2e2410b | `make lint` |
| No unintended latch, combinational loop, undriven or multiply driven net | none, whole block, in CI on the present RTL | `make elab` |
| SymbiYosys proofs of the five properties | 28 of 28 proofs and checks passed in 621 s with three jobs in an eight-core `.ci/run` of commit e19c5b4, among them the aligner's lock rule against a model of the specification that keeps the last quiet crossing's leader (link_lock, 572 s: a link locks only after three quiet crossings led by the offset it locks to, with no tie and no second run of 2 or more, the unit's first bit equal to the model's, another offset's run of 7 drops a lock, every drop clears the runs, only crossings with three valid words count, a restart onto a new stream keeps only the new word valid), one frame per accepted crossing at the pins with free strobes and resets, the buffer queue's bookkeeping, the payload buffer's row pointers inside its RAM, every field of a data frame at its place in all eight modes, each frame of modes 6 and 7 carrying its own crossing's whole record or its header alone, the table check's six status bits, the CRC trees against a serial CRC, the frame counters, the upset report's stages with the generator's and snapshot's settings, the snapshot buffer's stop exactly SNAPSHOT_POST entries after its trigger entry with no write after the run (snapshot_stop), and the generator's prediction check flagging every capture of an entry staged for a wrong number and no other (prediction_check), both by 4-step induction in about 2 s and both failing on planted copies; the voter check at the defaults in `make formal` and at the small and large sets in `make regress`. The packer's CRC field over the leaving frame is proved outside CI (`make formal-slow`), and the order from an empty queue over 29 cycles is undecided (`make formal-long`, known issues). field_place_frame hits its 1,200 s limit on a loaded machine and in the two-core run (known issues) | `make formal` |
| 30 one-line mutants killed or proved equivalent | 91 of 93 killed, 2 (M01 and M68) proved equivalent, none waived, among them M60 to M65 on the lines that version 1.5 changed, M67 to M74 on the aligner's compare tree and counted crossings, M75 to M87 on its quiet count and follower drop, and M88 to M99 on the quiet count's first bit, in 164 s and 1,043 CPU-seconds in the eight-core `.ci/run` of commit e19c5b4 | `make mutants` |
| 520 MHz at the slow ASAP7 corner, whole block in synthesis | on commit 176308d: worst setup slack +97.7 ps (aligner, restart token through the run update and the compare tree into a copy of a quiet count), no failing endpoint of 51,179, 349,471 cells, 50,543 registers, 44,503.5 um² and three RAM macros. The normalizer has +152.5 ps, the payload buffer +247.7 ps, the configuration unit +267.0 ps, the pattern generator +353.4 ps, the packer +369.5 ps and the snapshot buffer +483.5 ps, the frame CRC stage +502.5 ps and the worst macro pin +479.0 ps. Between builds of a unit's unchanged RTL its slack has moved by over 100 ps (syn/README.rst, "Results") | `make synth` |
| Synthesized netlist equal to the RTL | whole block proved, on commit 176308d (180 s for the whole target) | `make eqcheck` |
| Layout at 520 MHz: every net routed, no router DRC violation, no negative setup or hold slack at the slow (WC) and fast (BC) corners | 15 of 15 units pass, every unit of the block laid out from commit 176308d in one call of `make pnr` after `make synth` on a clean clone (801 s on eight cores): 483,847 cells and 56,657.8 um² in all, no router DRC violation, no unrouted or open net. The worst WC setup slack is +36.1 ps (aligner, from the input `pattern_restart_link[6]` into a copy of a lock offset) and the worst BC hold slack +16.8 ps (selector); the payload buffer, with its RAM macro placed by script, has +133.7 ps WC setup, and the configuration unit, 160,855 cells in one piece, +217.0 ps. The reset synchronizer's layout times its asynchronous input like any unit input (syn/README.rst, "Layout results") | `make pnr` |
| Routed netlists equal to their RTL | 15 of 15 units proved, on commit 176308d | `make pnr` (`make eqcheck-pnr`) |
| Every configuration bit and control register in three copies (review case R1) | 5,979 mt_dice_bit and 182 mt_tmr_reg instances, 25,587 flops, three per RTL bit, in the synthesized and the routed netlists of commit 176308d, all 25,587 copy flops in the units that hold them (configuration unit 19,080, aligner 3,996, time base 1,236, payload buffer 882, snapshot buffer 213, pattern generator 156, packer 24), and the reset synchronizer's three chains with two voted settle flops each | `make synth`, `make pnr` |
| Synthesized netlist passes a top-level test | pattern_self_test (seed 308), which loads and reads back the pattern memory of every link, hands every link to the generator, captures the output frames in the snapshot buffer and reads them back: 72,402 frames, 75,229 records and 1,634 I2C reads equal to the model and 62,463 data frames with their CRC checked, from random flop values; report_modes (seed 192): 31,449 frames, 32,489 records, 69 reads and 21,576 CRC frames; both on the netlist of commit b279488 | `make gate-test` (GATE_TEST=pattern_self_test GATE_SEED=308, and the default report_modes) |
| Synthesized netlist started from X leaves reset with every control output known | every output (m_link_strobe, every bit of m_link_data, i2c_sda_oe) known from the second clock edge after rst_n falls, in all 941,326 cycles of pattern_self_test (seed 308) and all 408,937 of report_modes (seed 192), with the same frames and reads equal to the model, on the netlist of commit b279488; the planted unknown of `make gate-xstart-planted` is caught | `make gate-xstart` (both tests), `make gate-xstart-planted` |
| CI within 90 minutes on two cores | missed. A `.ci/run` of commit 84f6e0e on a clean clone with an empty HOME under `taskset -c 0,1`, beside a six-core CI run and `make regress` on the other six cores, was stopped after 104 minutes with `make test` unfinished (67 of about 178 results): the top-level Verilator build with coverage took 3,791 s (3,199 s compiling), past the runner's 3,600 s limit, so its first case failed; the proofs took 3,664 s and 52 CPU-minutes beside the tests, with field_place_frame at its 1,200 s limit, and lint 1,130 s. The six-core run of commit dc66391 passed 6 of 6 in 93 min 10 s and 402 CPU-minutes (test 4,965 s and 302 CPU-minutes, formal 901 s, mutants 612 s, lint 534 s). The eight-core run of commit e19c5b4 (clean clone, empty HOME, nothing else running) passed 6 of 6 in 36 min 22 s and 267 CPU-minutes (test 2,013 s and 213 CPU-minutes, formal 622 s and 33 CPU-minutes, mutants 163 s, lint 160 s), which on two cores would be about 134 minutes of processor time per core at best. The same run of commit 919876e, whose tests and RTL are those of e19c5b4 but for line breaks, passed 6 of 6 in 59 min 9 s and 439 CPU-minutes (test 3,182 s and 333 CPU-minutes, formal 1,098 s and 62 CPU-minutes, mutants 355 s, lint 390 s) with nothing else of the session running; the cause of the slower run was not found. The lock rule's new cases made the unit testbenches of the generator (16 CPU-minutes) and of the 12-link aligner (11 CPU-minutes) the longest of them. The eleven 20,000-crossing runs and two voter-check sets left CI for `make regress` (about 15 CPU-minutes by measured parts); the estimate for two idle cores is about 179 CPU-minutes (doc/verification.rst, "Budget") | `.ci/run` |
| Everything that left CI still runs, before every sign-off | 57 of 57 passed on commit 05fe29d (the RTL of commit b279488, the quiet count kept per leader): the cases of dv/tests/cases/regress_tests.txt (the eleven 20,000-crossing runs and upset_pattern at the defaults, the cases at the small and large sets, and repeater at MAX_LINKS 11) in Verilator, the soak cases of dv/tests/cases/soak_tests.txt in the team's simulator, and the voter check at the small and large sets, in 2,183 s with three jobs on eight cores beside the upset campaign, a mutant run and the lock proof | `make regress` |

The accuracy settings (seeded random ternary weights, shifts and scales set
from the range of sums on calibration showers) are described in
doc/verification.rst, "Encoder checks". Synthesis builds for 85% of the period
to leave room for layout, while the constraints keep the 1923 ps clock (see
syn/README.rst).

## Known issues

- A link that locks on a copy of its header before its headers start to
  follow (a front end still starting up) delivers the copy's cells, with
  matching tags and no flag, until the header has qualified on seven
  crossings in a row beside it, so for up to six crossings after the headers
  start (doc/interface.rst, "Lock and loss"). One or two qualifications at an
  offset are common in random payload, so an earlier drop would also drop
  good locks.
- A header that fails on two of three consecutive counted crossings of a
  search can still lose the search to a copy beside it, which is then
  dropped when the header has followed seven crossings beside it
  (tb_aligner, header_fails_twice). With fewer failures no other offset can
  lead the three quiet crossings that a lock needs (doc/interface.rst, "Lock
  and loss").
- The lock proof (link_lock) takes about 560 s with two jobs, four times
  its time before the quiet count was kept per leader, which adds to the CI
  time.
- No mutant sits on the first bit's term of the aligner's upset flag, and
  tb_mt_link_aligner flips copies of the lock flag and run counters only.
  The upset campaign flips every copy of the first bit and found each one
  reported in the aligner's region.
- Random payload can drop a good lock when some other offset qualifies on
  seven crossings in a row. lock_copy_early (seed 344) saw this once, on
  link 9 at crossing 2764. The link is then flagged for at least three
  crossings while it searches again.
- With random payload some other offset qualifies on the first counted
  crossing of most searches, so most locks come one crossing after
  c0 + max(LOCK_N, 3) + 1. After a switch to the generator, whose first
  captured word is zero, locks mostly came on T + 6 whatever LOCK_N
  (pattern_live_switch).
- The lock proof (`make formal`, link_lock) ties off the pattern generator's
  inputs, so the delivery rule for flagged generated words is checked in
  simulation only.
- Of the upset campaign, only the whole protected list in upset_pattern ran
  on the RTL of the quiet count kept per leader (commit b279488). Of
  `make soak`, only the twelve soak cases of `make regress` ran on it.
- The layout settings assume that a macro's pins face the cells when it is
  placed at the core's right edge in R0 (syn/macro_place.tcl), which was seen
  for the register file and the one-port RAM of this block only.
- Of the upset campaign, only the protected list ran on the RTL of version
  1.5: whole in upset_pattern and encoder_long, and as a sample of 300 flops
  in threshold_long, auto_long and encoder_b_long. The whole list in those
  three tests, the single runs, the runs inside events, the event-handling
  registers, the datapath list and the unprotected sample were not run on
  it. The record verdict's new acceptance of a later record that the
  expected stream cut for room and that arrives with more of its cells and
  its frame's truncation flag cleared (doc/interface.rst, "Radiation
  hardening") is checked on worked records only (`make upsets-check`).
- The unit proofs of version 1.5 (`make formal`, snapshot_stop and
  prediction_check) take the trigger kinds' verdict from the snapshot
  buffer's own register and cut the pattern memory's read data, so whether a
  trigger kind fires on the right crossing and the parity check are left to
  the units' checkers and the top-level cases. The prediction rule has no
  concurrent assertion at the generator's ports, and the cut of a full
  snapshot ring is reached only through the induction, not by a cover
  trace.
- The cover point of a snapshot triggered by the output frames' self-check
  (cg_snapshot_trigger.output_frames.self_check) is a known coverage miss:
  the self-check fires only on a flip of the output register, which no
  top-level case makes, because the model does not see such a flip.
- The reference model refuses, rather than predicts, a pattern-window
  access that meets the four-cycle write on the memory port, which the I2C
  timing rules out, and a pattern memory flip inside the slot that reads its
  entry, whose cycle the specification does not give. It also refuses a
  stimulus whose frames depend on an entry that no slot has staged since
  reset or on a pattern word never written, and it lets the snapshot status
  registers change up to four cycles after their cause, because the
  specification gives no cycle for them. Its check of a window read that
  meets a write misses the write's first cycle: a mapped read whose row is
  read in the cycle in which a write is applied gets the word from before
  the write instead of a refusal (no top-level case reaches it).
- The deliberate test bug `record_count_unchecked` (the selector writes the
  count chain's count into the record's count field in place of the map's
  population count) is no longer caught, and `make test` lists it as a known
  failure. Its case, `record_length_upset` (seed 78), passes with the bug in
  place, because the payload buffer now counts every record's map itself and
  cuts a record whose map count, count field and length disagree, so the
  count field is one of three values and the fault changes no frame that
  this case makes. The row was not replaced by one that the present design
  can show.
- The processor time of `make formal` was not brought down measurably. Of
  3,596 CPU-seconds with two jobs, field_place_frame takes 1,484 and
  cfg_check_fields 432, and other engines and a cut of the packer's CRC
  trees were all slower on them. The changes that were kept (report_once to
  `make formal-slow`, report_contain on Bitwuzla, the voter check's cell
  netlists checked once each) save a few per cent. The run after them on
  commit 723ff9b failed: field_place_frame, unchanged, ran into the 1,200 s
  timeout at a load average of 30 to 44, where it had passed in 905 s at 5
  to 12, and alone right after it took 1,196 s, 4 s inside the limit. Its
  CPU time is not counted when it is stopped, so the target must be measured
  again on a quiet machine (doc/verification.rst, "Processor time").
- CI does not fit 90 minutes on two cores, and the aim of at most 150
  CPU-minutes was not reached after two attempts. Version 1.4's run took
  93 min 6 s and 185 CPU-minutes on two idle cores. The coverage build at
  -O2, the deliberate test bugs' early stop, the voter check's reuse of cell
  netlists, and the eleven 20,000-crossing runs and two voter-check sets
  moved to `make regress` save about 40 CPU-minutes by figures taken one by
  one on a loaded machine, while version 1.5 adds seventeen top-level cases,
  three unit and block testbenches, three deliberate test bugs, two proofs
  and six mutants; the estimate for two idle cores is about 179
  CPU-minutes. The two-core run of commit 84f6e0e, beside other runs on the
  other six cores, fails: the top-level Verilator build with coverage took
  3,791 s, past the runner's 3,600 s limit for a case, and the run was
  stopped after 104 minutes. The remaining levers (the soak cases at seed 1
  and the nine cases at the small and large sets, about 18 CPU-minutes) take
  away CI's only random mix and its only top-level runs away from the
  defaults, and were not taken. A run of CI on the eight cores of this
  machine passes within its two hours (six cores: 93 min 10 s). The lock
  rule's cases raised an eight-core run from 198 to 285 CPU-minutes
  (commit 4b395d7), and the run of commit e19c5b4 took 267 CPU-minutes, so
  two idle cores stay out of reach.
- Verilator 5.052 mixed up signals declared inside a generate loop of a bound
  checker: `$past`, flops and localparams of one iteration showed another
  iteration's values. The frame counter checkers therefore declare nothing
  inside their loops. Other checkers with such loops were searched only for
  `$past` of a loop-local signal, and none was found.
- The payload buffer's map count now has its own cycle at position 58, for
  which the selector hands over the record's body (count, map, codes,
  length and cell count) at 58 and its header at 59, a cycle apart. The
  count therefore sees the selector's record register as it stands at 58,
  and a map bit flipped in that register from 59 on is not seen, in any
  mode. Such a record leaves with its count and length agreeing and its map
  one cell off its codes, unflagged. The top-level upset cases flip the
  register at `MT_TP_RECORD`, which moved from 59 to 58 with this change,
  so `auto_upset_map` now flips the map in the cycle in which the buffer
  counts it, and no test flips it a cycle later. In version 1.4 the count
  of modes 6 and 7 saw the register at 59, in the same cycle as the select,
  and that path missed setup at WC in a trial layout made outside the
  make targets. On the RTL of
  commit f296db6 these passed in the team's simulator: the buffer's three
  unit testbenches, the selector's, the planted bug `queued_map_unchecked`,
  and the top-level cases auto_upset_map, record_count_map_flag,
  auto_upset_disagree, record_length_upset, auto_upset_long,
  threshold_poisson, threshold_long and auto_long at their listed seeds.
  `make lint` and `make elab` are clean. The rest of `make test`, `make
  formal` (whose payload buffer harnesses present the record at the moved
  position), `make mutants` and the upset campaigns were not run on this
  RTL.
- The proof that the frame CRC field equals the CRC of the rest of the frame
  did not close in its direct form (a serial CRC against the packer at
  MAX_LINKS 4, unfinished after 20 minutes). It is proved in two parts: the
  XOR trees equal the serial CRC on the empty message and on every
  single-bit message at 14 links (`make formal`, crc_tree), which covers
  every message only because both are linear in the message bits, an
  argument taken from how mt_crc_tree.v is written and not from the solver;
  and the packer's field equals the trees over the frame as it leaves
  (`make formal-slow`, field_crc_frame, 939 s, outside CI).
- The output self-check reads the output register two cycles after the
  frame's strobe (doc/interface.rst, "Frame CRC"). A flip of the output
  register later in the slot spoils the frame on the link, where the back
  end's CRC check sees it, but is not counted in CRC_MISMATCH, and links
  from OUT_LINKS up are covered by no CRC.
- The encoder accuracy target is met at latent widths 3 to 5 only in
  topology A, and at 3 and 4 only in topology B. At widths 6 to 9 the share
  of latents within 1 LSB of the floating-point network is 94.2%, 81.4%,
  66.9% and 56.9% in A, and 91.7%, 81.4%, 71.8% and 65.2% in B, and B has
  97.81% at the default width 5, where `encoder_accuracy_b` is a listed known
  failure of `make test` (`make encoder-accuracy`). Nearly all of the error
  comes from the 8-bit fractions of the normalizer, which the requirements
  fix: fed the normalizer's own fractions, the floating-point network agrees
  to 100% in A and 99.99% in B at width 5. B's settings follow A's rule with
  weights drawn over all 16 codes, and were not tuned to the result.
- The random mode walks (`mode_changes`, `mode_crosses`, `max_code_modes`,
  `threshold_mode_switch` and the soak tests) draw modes 5, 6 and 7 beside
  modes 0 to 4. With modes 6 and 7 drawn, the walk cases of `make test` and
  of `make regress` and all twelve soak cases passed in the team's
  simulator, and the walk and soak cases of `make test` also in Verilator.
  The walk cases of `make regress` have not run in Verilator, as `make
  regress` runs them, and no walk ran at further seeds (doc/verification.rst,
  "Automatic mode tests: commits and the limit").
- An upset that clears a bit of a record's cell count, or flips a bit of its
  map, between the selector's compare and its record register still shortens
  that record, but it no longer leaves as a plausible wrong one. The
  selector writes the map's own population count into the record and the
  count chain's count as its length, and the payload buffer cuts a record
  whose two disagree to the smaller, keeps that many of its map bits from the
  lowest address up, and sets the record's own truncation flag and its
  frame's (Mountaintop-CONC interface specification, "Radiation hardening";
  `record_count_map_flag`). A shorter record leaves more room, so when the
  buffer is nearly full a later record that would have been cut without the
  upset can fit whole, and its frame then carries it whole and unflagged,
  which the specification allows. The buffer also counts the map of every
  record it receives in the threshold-sum mode, so a flip in the map bits of
  the selector's record register after the count was taken from them is now
  caught: the record is cut to the smallest of its map count, count field and
  length, and it and its frame are flagged. `threshold_map_flip` flips such a
  bit six times, twice with the queue within one cell of full, and the
  model cuts the record the same way, so every frame is checked by the
  scoreboard. The flips are made only at the record register's hand-over
  cycle (`MT_TP_RECORD`), and only single map bits. The buffer's unit testbench
  also sets and clears map bits at the three parameter sets, with the queue
  nearly full and with the record cut to its room, and the planted bug
  `queued_map_unchecked` must fail it.
  The map is counted from the selector's record register at position 58,
  so a map bit flipped there in cycle 59 or later, after the count, goes
  unflagged in every mode. Version 1.4 counted it one cycle later for the
  automatic modes and caught such a flip there; the count's own cycle, which
  the layout needed, costs that cycle. No test flips the map after position
  58.
- The payload buffer's queued bits (its tail row and its RAM rows) have no
  error correction. A flip there spoils one bit of one queued record, in the
  frame that takes it, up to BUF_DEPTH crossings later, which the
  specification allows ("Radiation hardening"). The upset campaigns do not
  inject into the RAM rows.
- The antecedent counts of `make antecedents` come only from runs in the
  team's simulator. `make test` now runs the top-level cases and most
  testbenches in Verilator, so of its runs only the configuration unit's two
  testbenches and `tb_mt_link_aligner_sim` leave counts. The aligner
  testbench runs in both, because its case of a flipped copy of the lock
  flag and of the run counter is left out of Verilator builds.
- The soak tests read LINK_LOCKED and TAG_MISMATCH_COUNT only after every
  link has locked afresh at an active LOCK_N of 5 or more, and the other status
  registers and counters only once every planned event has passed, because
  the model refuses a read whose value the specification does not fix. The
  lock flags are therefore never read in the middle of a disturbance.
- The link source does not skip the crossing that an early relock passes
  over, so its tags run one behind the block's count until the next crossing
  reset. The soak tests send one right after every relock, and never let an
  early relock pass over an armed commit's target (which would delay the
  commit by an orbit).
- In the soak tests the crossing number jumps only while no commit is armed,
  except in the commit that a planned crossing reset delays. A shadow write
  inside a commit window came up 7 times in the 29 applied commits of the
  twelve runs, each one byte of HEADER, IDLE_WORD, TRAIN_WORD, a gain or a
  dense scale.
- The soak tests compare threshold-sum frames with the model word for word,
  but do not run the stream and discard-rule checks of the threshold-sum tests
  on them. They draw TRAIN_COUNT from 0 to 40 only and inject no upsets.
- A soak run took 2.6 to 9.3 minutes of wall time (about 2 to 3 minutes of
  processor time) on this machine at a load average of 36 to 50, against an
  aim of under about 4 minutes.
- The payload buffer's order proof (`make formal`, payload_buffer_order) is
  bounded at 30 cycles, which covers the first frame after reset that carries
  record bits. It does not fill the buffer or wrap the RAM rows, which would
  take about 150 cycles from reset. The queue's bookkeeping (share, occupancy,
  pointers, cut counts and flags) is proved without a bound
  (payload_buffer_order_queue), but the order of the bits is not. A
  k-induction with helper invariants for the chosen bit's place ran eleven
  rounds. Ten showed another unreachable state to exclude, and the last had
  not finished after 11 minutes.
  A bound of 29 cycles from an empty queue at any stream position, which fills
  the buffer and reads it back across the RAM's end in its third frame, runs
  outside CI (`make formal-long`, payload_buffer_order_wrap, 4-hour timeout).
  It is undecided at its last step: on the RTL of commit de0319b it
  checked steps 0 to 27 and had not finished step 28 after about 95 minutes,
  and runs on two earlier buffer RTLs stalled at the same step for 83 and 85
  minutes (smtbmc with Bitwuzla; the verification document has the details
  under "Order in the payload buffer"). Full and wrapped queues are checked
  in order only by the buffer's
  concurrent twin in the unit tests. The proof also leaves out the address map bits, whose cut the solver could not
  close. Its cut and flag checks take the map count from the buffer's own
  register, because a second count in the harness did not close step 15 in
  about five minutes. The count is checked against the map only by
  payload_buffer_whole, in modes 6 and 7. The occupancy proof (payload_buffer) stays bounded at 150 cycles.
- The voter check (`make formal`, voter_readers) reads Yosys's elaboration of
  the RTL at the three lint parameter sets, not the synthesized netlist.
- The block is laid out unit by unit and the units are not assembled. The
  wires between units and the one gate of the top level (the OR of the
  output upset flags) are not laid out, and each unit port is timed against
  a budget of 15% of the period on the far side (syn/README.rst, "Unit
  constraints"). Some ports have logic on both sides, such as the time
  base's event pulses and `tok_commit`, so a path across two units is
  bounded as a whole only by the synthesis timing of the block (+97.7 ps in
  `make synth` on commit 176308d), not by a routed layout.
- Unit inputs are timed for hold from an ideal launch edge against the
  propagated clock and 50 ps of uncertainty, so every input is padded by
  about the clock insertion delay. In `make pnr` on commit 176308d the
  normalizer's hold repair put in 7,243 buffers and the configuration
  unit's 36,302, most of which an assembled block with a balanced clock
  would not need.
- The RAM macro's Liberty has only a typical view, which synthesis uses at
  the slow corner and the layout at both WC and BC.
- A change to any RTL file synthesizes every unit again for `make pnr`
  (35 s for the configuration unit, at most 12 s for any other, on an idle
  machine) and runs every unit's equivalence check again (27 s for the
  configuration unit). Only a unit whose netlist changes is laid out
  again.
- The sign-off of a layout reads the router's DRC report of the detailed
  route. The fill cells placed after it are not checked for DRC again. A
  layout starts afresh when its netlist, settings, SDC, hooks or the make
  include with the flow's command change, but not when the router's
  version, the platform's files or a flow variable set in the caller's
  environment change; remove `$(BUILD)/pnr` after any of these. The BC
  corner's Liberty files hold arcs that the timer drops with a warning;
  what they would add to the BC checks was not measured.
- The gate-level runs (`make gate-test`, `make gate-xstart`) take one test at
  the default parameters, with zero-delay cell models and without the unit
  checkers, which cannot bind to the flattened netlist. The port checker and
  the scoreboard are the only checks there.
- The upset campaign injects only into idle I2C traffic in its shared runs.
  Relocks, fast commands, output link resets, link loss and commits are
  reached by 36 random runs and by the runs of every flop of the
  event-handling registers inside its event (`make upsets-event-flops`). The
  time base is not flipped group by group inside crossing resets, and the
  aligner's run counters and the payload buffer's queue entries are in no
  group. Most of these runs are batches of flips 3 cycles apart in one
  simulation, which count only when no output changes, so a flip whose effect
  a later flip of the same batch undid would go unseen. No protected or
  datapath injection has produced a frame flagged by its error flags; the
  detected outcome class is reached only by the output register flips,
  whose frames fail their CRC.
- The step of `make upsets` that checks that flips of the ten unprotected
  flops of dv/tests/cases/upset_datapath.txt reach the outputs runs each of
  its 80 injections in a simulation of its own, which took 23 to 38 minutes,
  two at a time. On commit fbc962c every one had a verdict: 23 gave unflagged
  wrong words and 57 were masked, and `make upsets` passed every step in
  1 h 40 min. On the RTL of version 1.4 (commit 9af84ea, in `make
  upsets-campaign`) 35 of the 80 changed the output and the step passed.
  Three of the ten flops (the packer's sum_code_reg[2] and the
  normalizer's sum_reg[10] and cut_reg[40]) changed no output at any of their
  8 crossings. The check needs only one run with wrong words, so such a flop
  does not fail it.
- In the unprotected sample of version 1.3 the unprotected threshold_long
  run needed a ninth round to judge its last 8 injections, so its target now
  runs 16 rounds (`UPSET_DATAPATH_ROUNDS`). The figures in the results come
  from the eight rounds of the first call and the ninth of a second call
  that reused them.
- No unprotected flip in the automatic modes has reached the two cases that
  must leave flagged (a record whose count and length disagree, or one
  longer than P). The six flips of the selector's cell count and the one of
  the buffer's record_cut_reg in auto_long changed no frame, so those paths
  are checked only by the directed top-level cases auto_upset_disagree and
  auto_upset_long.
- The record check of the unprotected sample sees only the frames of the
  injection's own window (24 crossings). A record that is still queued when
  the window ends is compared on the part already sent.
- The unprotected-flop check covers a sample of 1,000 of the 23,823
  unprotected flops, in two tests, and leaves out the 74 flops of the RAM and
  synchronizer wrappers.
- The reset of the RAM wrapper's held write enable (mt_ram_macro) cannot be
  seen at the ports except at power-up, because a held write that is not
  cleared only writes a row with its own data again, so no test or mutant
  can catch its loss.
- The top-level builds bind the hardened-cell checker to 19 sample cells of
  the configuration bank, not all 5,855, because checking every cell made the
  top-level run four times slower. Every cell kind is checked whole in
  tb_mt_dice_bit.
- The configuration unit's own testbench, and tb_mt_cfg_rad_modes which wraps
  it, run only in the team's simulator. It built and passed in Verilator
  before (`make vunit-tb_mt_cfg_rad`, 15 to 30 minutes of clang++), but on
  this RTL Verilator itself did not finish it in 10 to 19 minutes, with or
  without `dv/verilator.vlt`, and the coverage build of tb_mt_cfg_rad_modes
  was stopped after Verilator had taken 24 minutes and written 299 MB of C++.
  Its per-cycle model functions would need rewriting. Both are left out of
  `make coverage`.
- `i2c_cut_seven` covers a STOP and a repeated START after seven bits of a
  data byte, of each register address byte and of the device address, all at
  the I2C timing minimum. A cut byte in a read (the controller receiving) is
  not tested, because there the target may hold SDA low and no condition can
  be sent.
- `i2c_reset_low` drops rst_n 1 to 14 cycles into an SCL low phase of 16
  cycles, in six places of a transfer. Resets in longer low phases are not
  tested.
- The proof that the payload buffer's row pointers stay inside the RAM
  (`make formal`, payload_buffer_rows) runs at one size, MAX_LINKS 5 and
  BUF_DEPTH 4 (10 rows). Other sizes, the 78 rows of the defaults among them,
  are covered by the concurrent assertions of the unit and top-level tests.
- No test drives the RAM wrapper's flop array with a row past its end (the
  read is not taken, the write is dropped), because its checker fails any
  such address.
- Several checks are weaker than their names, as listed in "Mountaintop-CONC
  verification", "Where the checks are weaker than their names": the port
  checker's `frame_follows_strobe` fails only if frames stop (the exact
  latency is checked by the strobe twin and the scoreboard),
  `control_outputs_known` is off while the core is in reset (only `make
  gate-xstart` checks the outputs from the second edge of reset), and the
  dense layer's `a_within_limit` cannot fail at LATENT_WIDTH 9. The antecedent
  covers count in the team's simulator only, because Verilator builds leave
  them out.
- The two payload buffer checkers compute the whole length of a record with
  the same twelve lines, one in the unit checker and one in the formal
  twin, which a shared function could serve.
- The port proof (`make formal`, strobe_ports) closes only with helper
  invariants on the time base's internal state, at MAX_LINKS 4, with the
  aligner and configuration nets into the time base cut to free inputs.
- The top-level cases run only at the defaults and at the small and large
  lint sets, each end of a range together with the other ends of its set. A
  value in between (such as a repeater frame in a build of exactly 11 links)
  and a mix of ends (such as MAX_LINKS 4 with ACC_W 24) are no longer run.
- The rule tests (check_ranges and the others of "Rules and their tests")
  run at the default parameters only, apart from check_ranges at the small
  set, and they time their
  commits and fast commands with fixed margins of 300 to 1,200 crossings that
  suit the testbench's I2C controller of today.
- The payload buffer's copy of P (`u_cap`) holds the old P at the decision of
  a commit that changes it. That decision never reads the copy, because such a
  commit discards the queue or finds it empty (doc/microarchitecture.rst,
  "Payload buffer (mt_payload_buffer)"), but the buffer does not check this
  itself. The unit testbench's upset list does not inject into the 27 copy
  flops of `u_cap`, and the upset campaign (`make upsets-event-flops`) flips
  each of them once inside a threshold-sum commit or output link reset (8 of
  them inside the commits of threshold_shrink_p), all corrected and counted,
  but not aimed at the decision of a commit that changes P.
- The block's worst setup slack in synthesis moved by over 100 ps between
  builds of the normalizer's unchanged RTL (+12.8 to +169.0 ps), so the
  margin of one build can swing by that much (syn/README.rst, "Results").
- The payload buffer compares the record's length with P straight from the
  configuration port, where its other arithmetic on P uses the voted copy
  of the cycle before (`u_cap`). It meets timing and was left as it is. The
  buffer's worst routed path at WC in `make pnr` on commit 176308d is the
  length compare of the automatic modes, from the input `record_length[5]`
  into `payload_reg[18]` (+133.7 ps).
- No top-level case runs at 5, 7 or 12 links, where a whole record of modes
  6 and 7 can be two bits longer than the threshold-sum stream's payload
  (design review note n3), and `make lint` runs at 4, 13 and 14 links, so
  the buffer's wider output for that case is not exercised. A Verilator lint
  of the block at 5 links was clean when the change was made.
- dv/run_top_test.py builds every cached Verilator binary again whenever the
  script itself changes, because its own modification time counts as a source.
- The register bank holds about 2.9 kbit per copy (728 two-bit weights among
  them), below the requirements' estimate of about 4 kbit, because the
  specification's fields add up to that.
- The upset report's proofs (`make formal`, report_window and
  report_contain, and report_once in `make formal-slow`) run on the packer
  at MAX_LINKS 4 with any valid table, a free input held from the first
  cycle. report_commit lets a valid table change at every commit and
  reset, and proves that each pulse is carried by its owner frame if that
  frame's table enables the field and dropped otherwise. The containment
  miter still holds its table, so a commit is covered there only by the
  top-level cases (report_disabled, report_reset_start and the random
  tables). The containment miter does not compare the self-check's
  CRC_MISMATCH pulse, which stays low only because the CRC field is right
  (field_crc_frame) and the self-check uses the same tree module, an
  argument, not a proof.
- The proof of a mismatch reaching `upset_report` two cycles later through
  mt_cfg_rad's two stages, with and without a flip of their copies
  (report_stages, flip_report_stages), cuts the sub-units at their mismatch
  ORs and leaves the other units' upset_control free, so the way from each
  cell to those points is structural only (`check_voters`, forward through OR
  gates), and that nothing but mismatches joins those ORs rests on reading
  the RTL.
- Three tests of the upset campaign that commit four or five random tables
  (threshold_train_commits, threshold_mode_switch and mode_changes) had no
  seed among the first 60 with the report and CRC fields in every table. They
  keep their old seeds, and their flips in frames without the field are
  judged by the rule that such a frame must not change at all.
- The earlier unprotected finding's run (`u_threshold_sel.partial_reg[43]` at
  cycle 118,075 of threshold_long seed 40) no longer meets the situation of
  that finding, because the random tables now draw the report field and
  the stimulus changed. It was not derived again.
- The mutant rows of version 1.4 (M51 to M56) were drawn on the packer and
  the configuration unit only. The reset synchronizer's settle flops are in
  the top level, which dv/mutants/draw.py did not know as a unit; it is now
  the unit reset_sync, whose three rows (M57 to M59) were drawn afterwards on
  the lines version 1.4 changed. Its block testbench caught the five deliberate
  faults tried on it and its proof six of seven. The seventh (a single second
  settle flop in place of their vote) behaves the same under a single flip.
- A flip of a first settle flop of the reset synchronizer is a mismatch in
  two cycles, and counts twice in UPSET_CONTROL_COUNT, as the specification
  says. Loading the second stage from the vote of the first would make it one.
- The upset campaign checks which counter counted a protected flip by the
  configuration unit's two counting pulses (`config_upset_reg` and
  `control_upset_reg`) in each injection's window, one per mismatch cycle,
  not by reading UPSET_CONFIG_COUNT and UPSET_CONTROL_COUNT over I2C. Where a
  window is shorter than 8 cycles (the batches of `make
  upsets-event-flops`), only the run's totals are compared. The check ran on a
  sample of 12 protected flops only, not on the whole campaign.
- `report_settle_window` flips chain flops in the first cycle after reset and
  just after the window, and a first chain flop in the window's first cycle,
  but no chain flop with its mismatch in the window's second cycle beside
  another chain mismatch in the first, because the synchronizer's bound
  checker allows no chain mismatch in two cycles running. Chain flips inside
  reset are met only by the synchronizer's block testbench.
- `read_back` reaches REPORT_FIELD (0x0134 and 0x0135) only when its random
  draw falls there, so a given case may not read it.
- A top-level case whose bound checker assertion fires still prints its own
  last line as a pass. The runner fails the case on the assertion's message,
  so the verdict is right, but the log's last line misleads.
