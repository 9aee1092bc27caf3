Mountaintop-CONC verification
=============================

The block is checked against one transaction-level reference model, written in
Python and NumPy from the interface specification alone. The SystemVerilog
testbench drives the top level through a deserializer model, a fast-command
source and an I2C controller model, and a scoreboard compares every output word
of every crossing, and the cycle in which it leaves, with the model.

Flow of a top-level test
------------------------

A test runs in three steps, all from ``make test``:

1. The testbench runs its stimulus without the block (parameter ``WITH_DUT``
   0) and writes the port-level stimulus file.
2. The reference model reads the stimulus file and writes the expected file.
3. The testbench runs again with the block and the same seed, so it drives the
   same stimulus, and its scoreboard checks every frame and every I2C read
   against the expected file.

Stimulus file
-------------

One record per line, in cycle order, ``#`` starts a comment. FCMD and the
link words are hex, every other number is decimal. Cycle c is the c-th clock cycle of the
run, counted from 0. Inputs given for cycle c are sampled at the rising edge
that ends it, and outputs seen in cycle c are those sampled at that edge.

================================================ ===================================
Record                                           Meaning
================================================ ===================================
``param NAME VALUE``                             build parameter (MAX_LINKS, ACC_W,
                                                 BUF_DEPTH)
``reset C0 C1``                                  rst_n low in cycles C0 to C1 - 1
``strobe C FCMD W0 ... W11``                     s_link_strobe high in cycle C, with
                                                 s_fast_cmd and the twelve words
                                                 (hex)
``i2c_write C ADDR DATA``                        one data byte written: SCL rises at
                                                 the pin for its last bit in cycle C
``i2c_read C ADDR``                              one data byte read: SCL falls at the
                                                 end of the acknowledge before it in
                                                 cycle C
``upset C R``                                    a cell of region R (0 to 3) has a
                                                 mismatch in cycle C: one copy flipped
                                                 and seen by the edge that ends C (by
                                                 the edge that ends C - 1 for the
                                                 first flop of a reset synchronizer
                                                 chain)
``upset C 1 chain``                              the same for a flop of a reset
                                                 synchronizer chain, which the model
                                                 drops in reset and in the first two
                                                 cycles after reset
``record_map C BIT``                             map bit BIT of the threshold-sum
                                                 record of the token that starts in
                                                 cycle C is flipped after its count
                                                 and length were taken
``pattern_flip C ROW BIT``                       bit BIT (0 to 63) of row ROW (0 to
                                                 127) of the pattern memory inverted
                                                 in cycle C, seen by every access of
                                                 the port from C on
``end C``                                        last cycle of the run
================================================ ===================================

Expected file
-------------

================================================ ===================================
Record                                           Meaning
================================================ ===================================
``frame C W0 ... Wn``                            m_link_strobe high in cycle C, with
                                                 MAX_LINKS words (hex)
``read C ADDR DATA``                             the byte the read at C returns, DATA hex
``note TEXT``                                    ignored by the scoreboard
================================================ ===================================

The model refuses a stimulus whose outcome the specification leaves open, for
example a register write presented within a few cycles of a commit decision,
and says why, so the test generator must keep such events apart.

Soak tests
----------

The other top-level tests drive one kind of event at a time. The two soak
tests mix them all under traffic, the way the block will meet them in the
detector, and check every frame and every register read against the model.
``soak`` draws each new packing table in any mode the build carries, modes 5
to 7 included, and ``soak_threshold`` draws the threshold-sum mode for most of
them. After
bring-up a run goes through rounds of shuffled actions until 12,000 crossings
have passed. The round under way is finished, so a run takes 14,000 to 19,000
crossings. Every round holds these actions:

================== ============================================================
Action             What it does
================== ============================================================
commit (3)         draws a legal configuration from the last valid one (now
                   and then a new mode and field table, and new LATENT_WIDTH,
                   BC_N, OUT_LINKS, LOCK_N, LOSS_N, LINK_ENABLE, TAG_OFFSET,
                   frame words and slices of the gains, thresholds and
                   weights, and half the time new weights when the table
                   moves between the encoder topologies, and in modes 6
                   and 7 now and then a new AUTO_MAX_CELLS that P still
                   holds, and the frame CRC field half the time), writes the
                   bytes that differ from the shadow and
                   arms it. The commit is then applied, cancelled (alone or
                   with arm), replaced by a second arm, rejected for its target,
                   rejected by the check after one rule of the table check is
                   broken, or delayed by a crossing reset that jumps over its
                   target. An applied commit may take a shadow write inside its
                   window, and an output link reset on its target crossing or
                   up to three crossings before it.
events (2)         plans missing, off-phase or doubled strobes, invalid
                   fast-command words, an orbit, input link or output link
                   reset, loses an input link to zero or random words, or
                   brings the lost links back at a new bit offset. Each commit
                   plans a few more, spread over its register writes.
relock or          moves the strobe by 1 to 6 cycles either way and follows the
crossing reset     relock with a crossing reset, or sends a crossing reset off
                   the wrap
status             reads ORBIT_COUNT, COMMIT_STATUS, CHECK_STATUS, the event
                   counters, LINK_LOCKED and TIME_STATUS, and now and then
                   clears some counters and reads them again
shadow             reads parts of the shadow, with a current-address read, an
                   access to another device, a write to a read-only or an
                   unmapped register, or a read across the address wrap
block reset        in about two rounds of five, half the time with a commit armed
                   that the reset drops
generator          in about one round of three: while no link is on the
                   generator, writes the entries that a draw of one to three
                   neighbouring links (all twelve one time in ten) and a
                   PATTERN_LENGTH code needs, then switches the links on with a
                   random slip and header in two commits, disabled in the
                   first. While links are on it, it changes the links, length,
                   slip and header in one commit, or switches every link back
                   to the deserializer. GEN_ERROR_COUNT and PATTERN_STATUS are
                   read after each.
snapshot           in about two rounds of five: arms a run with a random
                   source, POST, crossing and trigger kinds the source can
                   see (one arm in ten adds a kind it cannot, and is refused),
                   a quarter of the time with a manual trigger, plans a few
                   events, now and then writes a manual trigger, stops the run
                   and reads the status and some entries back
================== ============================================================

Cell data changes between showers, random codes, pedestals, all codes at
their maximum and all zero. A run ends with every link back, the right tag
offset and every counter still, so that the last reads of the run are fixed.

The tests keep apart the events whose outcome the specification leaves open,
as the model asks:

* Status registers and counters are read only after every planned event has
  passed by 24 crossings. A link that searches can lock for a while at an
  offset where payload bits pass for headers (likely at a low LOCK_N, and for
  as long as the payload repeats, as with every code at its maximum), and then
  fail now and then and mismatch its tag. After any event that makes a link
  search, LINK_LOCKED and TAG_MISMATCH_COUNT are therefore read only once an
  input link reset under showers or random codes, at an active LOCK_N of 5 or
  more, has made every link lock afresh, and never while a link sends random
  words. ORBIT_COUNT is read away from crossing 0.
* A wrong TAG_OFFSET is never a multiple of 4, so it mismatches on nearly every
  crossing, and TAG_MISMATCH_COUNT is read under it only once the count has
  saturated. It is cleared only under the right offset.
* No register write is under way while the slot phase jumps (a relock, or the
  lock after a reset), and the crossing number jumps only in the actions that
  make it jump, never while a commit is armed, except in the commit that a
  crossing reset delays.
* Planned strobe errors and fast commands keep a free crossing between them,
  so two runs of off-phase strobes never join into the four slots of a relock.
* A generated stream repeats every 1 to 16 crossings, so LINK_LOCKED and
  TAG_MISMATCH_COUNT are not read while a link is on the generator, and a run
  switches every link back to the deserializer before its last reads. Links
  join the generator while it does not own the memory disabled, as in the
  pattern tests, and a link joins one that owns it only when every entry of
  the old and the new length is in the memory.
* Snapshot control writes that may carry a manual trigger are placed at
  phase 4 of a token, away from the ends of entries. The snapshot status is
  read only after the stop that ends every run, and the window only after it.

``make soak`` runs every soak case of the list, two at a time, outside CI,
and so does ``make regress``. ``make test`` runs both tests at seed 1.

Soak results
~~~~~~~~~~~~

Every run below passed: every frame and every read equal to the model, with
every unit checker bound. Crossings are counted after bring-up.

============== ==== ====================================== ========= ====== =====
Test           Seed Parameters                             Crossings Frames Reads
============== ==== ====================================== ========= ====== =====
soak           1    defaults                               16,041    24,742 117
soak           65   defaults                               18,520    27,298 118
soak           66   defaults                               14,787    23,387 77
soak           67   defaults                               16,653    25,347 121
soak           68   MAX_LINKS 4                            18,675    27,270 107
soak           69   MAX_LINKS 14, BUF_DEPTH 16, ACC_W 24   15,507    24,010 88
soak_threshold 1    defaults                               17,770    26,502 105
soak_threshold 70   defaults                               14,296    23,115 85
soak_threshold 71   defaults                               17,654    26,153 109
soak_threshold 72   defaults                               17,670    26,202 129
soak_threshold 73   MAX_LINKS 4, BUF_DEPTH 4               14,442    22,884 89
soak_threshold 74   MAX_LINKS 14, BUF_DEPTH 16, ACC_W 24   18,384    26,884 124
============== ==== ====================================== ========= ====== =====

Together the twelve runs took 200,399 crossings, 303,794 frames and 1,269
reads. They made 105 commits: 29 applied (7 with a write in the window and 9
with an output link reset on or just before the target), 15 cancelled, 15
replaced by a second arm, 16 rejected for the target, 17 rejected by the check
and 13 delayed by a crossing reset. They drew 41 tables (16 threshold-sum, 8
super-trigger-cell, 6 encoder, 6 repeater and 5 best-choice), and sent 35 runs of
missing strobes, 44 of off-phase and 40 of doubled strobes, 17 relocks, 15
crossing resets off the wrap, 34 runs of invalid fast-command words, 25 orbit,
34 input link and 34 output link resets, lost an input link 56 times and
brought lost links back 36 times, and reset the block 10 times (6 of them
dropping an armed commit). A run took 2.6 to 9.3 minutes of wall time on this
machine at a load average of 36 to 50, about 2 to 3 minutes of it processor
time.

These twelve runs were drawn before the soak tests drew mode 5. Drawn with
mode 5, the runs below passed on the RTL of commit 50c21ca, each with every
frame and read equal to the model. The last column counts the applied
commits, bring-up's included, whose shadow held MODE 5.

============== ==== ====================================== ========= ====== ===== ======
Test           Seed Parameters                             Crossings Frames Reads Mode 5
============== ==== ====================================== ========= ====== ===== ======
soak           1    defaults                               18,317    26,998 92    2
soak           65   defaults                               16,487    25,407 91    3
soak           66   defaults                               17,837    26,487 90    1
soak           68   MAX_LINKS 4                            18,661    27,429 121   5
soak           69   MAX_LINKS 14, BUF_DEPTH 16, ACC_W 24   14,670    23,158 90    1
soak_threshold 1    defaults                               16,019    24,752 92    0
soak_threshold 70   defaults                               14,246    23,067 85    0
soak_threshold 73   MAX_LINKS 4, BUF_DEPTH 4               15,883    24,315 90    0
============== ==== ====================================== ========= ====== ===== ======

The other four soak cases of the list passed with mode 5 in the walks on the
tree of commit 0152c0b (RTL unchanged since 50c21ca), in the team's simulator,
each with every frame and read equal to the model: ``soak`` seed 67 (27,952
frames, 111 reads), and ``soak_threshold`` seeds 71 (22,704 frames, 83
reads), 72 (25,395 and 128) and 74 at the large set (26,884 and 124). Their
commits of mode 5 were not counted.

With the generator and snapshot actions in the rounds, every soak case of the
list and both cases at seed 1 passed in the team's simulator on the tree of
commit 58f22ed (the cases at seed 1 on 1dd4024, whose changes since touch the
cover points only), each with every frame and read equal to the model. The
last two columns count the commits that switched links onto the generator
and the snapshot runs.

============== ==== ====================================== ========= ====== ===== ========= ========
Test           Seed Parameters                             Crossings Frames Reads Generator Snapshot
============== ==== ====================================== ========= ====== ===== ========= ========
soak           1    defaults                               21,594    30,449 266   1         2
soak           65   defaults                               21,097    30,171 172   1         1
soak           66   defaults                               16,032    25,011 73    1         0
soak           67   defaults                               19,614    28,444 175   1         1
soak           68   MAX_LINKS 4                            15,340    24,073 94    0         0
soak           69   MAX_LINKS 14, BUF_DEPTH 16, ACC_W 24   17,729    26,444 126   1         1
soak_threshold 1    defaults                               19,763    28,637 108   1         0
soak_threshold 70   defaults                               15,241    24,224 149   0         1
soak_threshold 71   defaults                               14,780    23,726 119   0         2
soak_threshold 72   defaults                               15,933    24,675 166   0         1
soak_threshold 73   MAX_LINKS 4, BUF_DEPTH 4               15,341    24,026 132   0         1
soak_threshold 74   MAX_LINKS 14, BUF_DEPTH 16, ACC_W 24   16,356    25,008 100   1         0
============== ==== ====================================== ========= ====== ===== ========= ========

A run holds only one or two rounds, so the twelve runs made 7 commits that
switched links on (length codes 0 to 4, slips 0 to 30, both headers, one of
them with all twelve links), 3 that switched them back, none that changed
the settings under replay, and 10 snapshot runs. Two runs drew neither
action. Settings changed under replay only in three runs of a copy of the
tests with the rounds weighted toward the two new actions (``soak`` seeds 2
and 3 and ``soak_threshold`` seed 4, 10 such commits and 10 snapshot runs),
which passed but are not cases of the list. The last round finishes after the
12,000 crossings, so the runs now take up to 21,600 crossings, about a sixth
more than before.

Encoder topology B tests
------------------------

Mode 5 runs the encoder with four filters of 4-bit weights. Its top-level
tests bring the block up in mode 5 with the weights drawn from -8 to +7, and
the scoreboard checks every frame against the model as in any other test.
Where the input is the same on every crossing, the tests also work out the
latents themselves from the steps of the interface specification and compare
them with the model's expected frames, so a fault shared by the model and the
block still shows.

========================== =================================================================
Test                       What it checks
========================== =================================================================
encoder_b_long             20,000 crossings of showers, random codes, pedestals and codes at
                           the maximum, with the latency of every frame
encoder_b_max_code         all 48 cells at the maximum code, the latents worked out by the
                           test and the module sum code
encoder_b_zero_sum         all cells zero: zero latents, a zero module sum and the zero-sum
                           flag in every frame
encoder_b_link_loss        one link sending zeros and then random words for 60 crossings
                           each, and LINK_LOCKED read while no link can change its lock
encoder_b_crossing_reset   two crossing resets off the wrap, and OFF_WRAP_COUNT
encoder_b_commit_live      new gains, then new weights and scales, committed under traffic
encoder_b_topology_commits mode 5 to 0 and 0 to 5, each with the new topology's weights in
                           the same commit
encoder_b_threshold_switch mode 5 to 1 with the queue empty, then 1 to 5 with records
                           queued: the first frame in mode 5 has the truncation flag and the
                           one after it does not
encoder_b_refused          three commits that the table check refuses: the mode field
                           disabled in mode 5 and in mode 0 (the design review's finding 12)
                           and P below 16 x LW in mode 5. CHECK_STATUS and COMMIT_STATUS
                           read 0x10 after each, and the frames stay in mode 5.
encoder_b_weight_extremes  every weight -8, every weight +7, and the two alternating, each
                           under showers, random codes and codes at the maximum
encoder_b_full_fraction    the design review's finding 11: one cell with a gain, so its
                           fraction is 255, under taps of weight -8 (see below)
encoder_b_clamp            equal gains, codes at the maximum and every weight +7, so every
                           dense sum is 28,560 (also at the small and the large set)
========================== =================================================================

Commits between the topologies are checked for crossings that mix the old and
the new configuration. From eight crossings before the target to eight after
it every cell is at its maximum code, so each side of the target reads one
value. The test takes the latents of those sixteen expected frames and fails
when any frame matches neither side, or when the two sides read the same
latents, since the check would then prove nothing.

In ``encoder_b_full_fraction`` the cell sits at row 1 and column 1 of its
plane, so all four windows of every filter hold it. Filter 0 has -8 on every
tap and filter 1 +7 with no shift, which gives four activations of 255. Each
latent has -8 on one of those and +7 on the other three, so the dense sum stays
above zero and the product -8 x 255 shows in the latents. A window with all 27
fractions at 255 cannot be reached at the top level, because the fractions of
one crossing add up to about 256. That case is left to the unit tests.

``encoder_b_clamp`` picks the dense shift so that a sum clamped to 8,191 at
ACC_W 14 gives latents below their maximum. The clamped and the full sum then
give different latents, and the test stops if they do not. At ACC_W 24 the
same test checks the full sum.

The random mode walks draw mode 5 beside modes 0 to 4: ``mode_changes``
commits each mode twice, ``mode_crosses`` walks all 30 changes among the six
modes, ``max_code_modes`` visits each mode with every cell at its maximum,
``threshold_mode_switch`` leaves the threshold-sum mode for each other mode
with records queued, and the soak tests draw their tables from all six. A
mode-5 table has the mode field enabled and P of at least 16 x LW, as in mode
0, and its latent width is drawn to fit the build. Bring-up writes topology
A's weights. When a walk moves to the other encoder topology, half the time
it writes new weights for that topology with the same commit (B's drawn from
-8 to +7), and otherwise B reads A's codes as nibbles or A reads B's nibbles
as codes, which the specification defines and the model follows.

With mode 5 in the walks, these cases passed on the RTL of commit 50c21ca in
the team's simulator, each with frames in mode 5: ``mode_changes`` seeds 33,
35 (large set) and 37 (small set), ``max_code_modes`` seeds 34 and 36 (small
set), ``mode_crosses`` seed 62 (every change of the walk, 7,628 frames in mode
5) and ``threshold_mode_switch`` seeds 46 and 47 (small and large set). The soak runs
are listed under "Soak results". In the two-core CI run of commit 0152c0b
every case of ``make test`` passed with the checking pass in Verilator, and
``mode_crosses`` hit all 30 bins of ``cg_mode_change``. ``make regress``,
which runs the cases at the small and large sets in Verilator, has not run
since the walks draw mode 5, and no further seeds were run.

On the RTL of commit 5127414 all 13 cases passed in the team's simulator, and
again with the checking pass in Verilator with coverage, which hit the bins of
mode 5 in ``cg_frame_mode`` and the four mode-5 changes of ``cg_mode_change``.
The expected frames agreed with the latents that the tests work out themselves
in every frame checked. ``encoder_b_long`` measured 20,000 frames, each 64
cycles after its strobe.

Automatic mode choice tests
---------------------------

In modes 6 and 7 every crossing leaves either as its own record or as the
latents of one encoder topology, chosen by its occupancy against
AUTO_MAX_CELLS. The tests bring the block up in mode 6 or 7 with thresholds
drawn between two codes at each cell's gain, half of them exactly at the
energy of the upper code, so that a cell at that code meets its threshold
with no margin. The scoreboard checks every frame against the model as in
any other test.

Beside the scoreboard, the testbench checks every frame of an automatic mode
against the specification itself:

* the mode field is 6 or the mode's latent code (0 in mode 6, 5 in mode 7);
* a record frame carries the record of its own crossing, with a count equal
  to the cells in its map and at most AUTO_MAX_CELLS, its own truncation bit
  clear, link and strobe error bits equal to the frame's flags, zeros from
  bit 69 + 7 x count up and record pointer 0;
* a latents frame has zeros above 16 x LW and record pointer 0x1FF;
* a frame with the zero-sum flag carries an empty record and a zero module
  sum code, since every threshold is above zero;
* no frame has the truncation flag, since nothing is queued or discarded;
* a training frame carries TRAIN_WORD below OUT_LINKS and IDLE_WORD above.

Where a test needs an exact occupancy, it names the cells that meet their
thresholds for a run of crossings, and the cell source draws every other cell
below its own threshold. The test then knows each crossing's map, and checks
both the choice and the map of every record frame.

=================== ===============================================================
Test                What it checks
=================== ===============================================================
auto_long           20,000 crossings in mode 6 at an AUTO_MAX_CELLS of 12 to 28, with
                    the latency of every frame. Parts of 500 crossings draw Poisson
                    occupancy well below or well above the limit, or showers, random
                    codes, pedestals, codes at the maximum, zero cells or a mean at
                    the limit. Records and latents must each make up a third of the
                    frames or more, counted in the block's frames and in the
                    expected file.
auto_b_long         the same in mode 7
auto_boundary       occupancy exactly one below, at and one above the limit, each
                    twice with other cells, at the limit 0 and at the largest limit
                    the build carries (48 at 13 links, 7 at 4 links), each in modes
                    6 and 7
auto_refused        commits that the table check refuses: the mode, error flags or
                    payload field disabled, P below 16 x LW, P below the longest
                    record, and each AUTO_MAX_CELLS from 49 to 63. CHECK_STATUS is
                    read against the specification's value before each commit
                    (0x10, or 0x12 where the limit is above 48 and its record does
                    not fit P), COMMIT_STATUS must read 0x10 after it, and the
                    frames stay in the table of bring-up. The limit 63 in mode 0 or
                    5 reads CHECK_STATUS 0.
auto_link_loss      mode 7 with one link sending zero words and then random words.
                    The selected cells of the other eleven links are exact in every
                    crossing. While the link sends zero words every frame has the
                    link error flag and no record maps one of its cells.
auto_zero_sum       every cell zero, at the limit 0 in mode 6 and below a limit of 1
                    to 20 in mode 7. The log shows the first frames, each an empty
                    record of 69 bits with the zero-sum flag.
auto_max_code       every cell at the maximum code: latents in mode 6 below the limit
                    48 with the module sum code worked out by the test, then in mode
                    7 at the limit 48 the record of all 48 cells, each energy code
                    worked out by the test
auto_crossing_reset two crossing resets off the wrap in mode 6, and a third that
                    delays a commit of a wider limit. Around the delayed target the
                    occupancy is one above the old limit, so the frames before it
                    carry latents and those from it records.
auto_out_link_reset output link resets in mode 7: training frames, a second reset
                    during training, a commit of new training settings and limit
                    with a reset on its target, and TRAIN_COUNT 0
=================== ===============================================================

On the RTL of commit c1da57e all ten cases passed in the team's simulator,
and again with the checking pass in Verilator with coverage, each with every
frame and read equal to the model and no error from the testbench's own
checks. ``auto_long`` (seed 161, AUTO_MAX_CELLS 22, P 223) sent 9,775 records
(48.9%) and 10,225 latents frames, and ``auto_b_long`` (seed 162,
AUTO_MAX_CELLS 16, P 181) 10,319 records (51.6%) and 9,681 latents frames,
the same counts in the block's frames and in the expected file. Both measured
20,000 frames, each 64 cycles after its strobe. Wall times, taken two cases at
a time on the shared machine at a load of 12 to 26:

======================================== ================ ====================
Case                                     Team's simulator Verilator, checking
                                         (both passes)    pass with coverage
======================================== ================ ====================
``auto_long`` seed 161                   120 s            68 s
``auto_b_long`` seed 162                 110 s            70 s
``auto_boundary`` seed 163               88 s             41 s
``auto_boundary`` seed 164 (small set)   57 s             (runs in the
                                                          simulator)
``auto_refused`` seed 165                115 s            70 s
``auto_link_loss`` seed 166              59 s             25 s
``auto_zero_sum`` seed 167               81 s             34 s
``auto_max_code`` seed 168               75 s             25 s
``auto_crossing_reset`` seed 169         70 s             24 s
``auto_out_link_reset`` seed 170         62 s             25 s
======================================== ================ ====================

The Verilator column for the short cases is the whole case (stimulus pass in
the simulator, model and checking pass), and for the two long ones the
checking pass alone, beside the one coverage build they shared (232 s).

Automatic mode tests: commits and the limit
-------------------------------------------

The random mode walks draw modes 6 and 7 beside modes 0 to 5:
``mode_changes`` commits each of the eight modes twice, ``mode_crosses``
walks all 56 changes among the eight mode codes,
``max_code_modes`` visits each mode with every cell at its maximum,
``threshold_mode_switch`` also leaves the threshold-sum mode for modes 6 and
7 with records queued, and the soak tests draw their tables from all eight.
A table of mode 6 or 7 has the mode and error flags fields enabled, and P
holds both 16 x LW and the longest record that its limit lets through. The
limit is a few cells most of the time and now and then the largest that P
and the links hold, up to 48 at 13 links. The soak tests also change the
limit alone now and then, within P. The walks' mode check takes a mode field
of 6 or of the mode's latents code (0 in mode 6, 5 in mode 7) in these modes.
Modes 5 and 7 read topology B's weights and the others topology A's, and one
task of the tests picks the weight draw by that for the walks, the soak
tests' table draws and their bring-up.

Two more tests check the commits and the limit on their own. The planned
crossings keep every link enabled and the gains and thresholds at reset (1.0
and 4095), so that the cell source can put exactly the cells it is given
above threshold. A selected cell's energy code in a record is then its own
charge code, and the tests check the model's record frames against the
record format of the Interface specification ("Threshold-sum records"), code
for code, besides the scoreboard's check of the block against the model.

====================== =================================================================
Test                   What it checks
====================== =================================================================
auto_commits           each automatic mode to each of modes 0 to 5 and back, and 6 to 7
                       and 7 to 6 with the new topology's weights in the same commit,
                       each target frame and the one after it against the discard rules
auto_limit_commits     AUTO_MAX_CELLS raised to the most that P holds, lowered to 0 and
                       raised again under traffic, in both automatic modes, and one
                       commit of MODE and the limit together (also at the small set)
====================== =================================================================

In ``auto_commits`` a Poisson load about the limit (a mean of the limit plus
0.7 cells) keeps both kinds of frame coming in the automatic modes, and the
threshold-sum mode runs records of 1.1 x P, so records are queued where it is
left. The first frame in the automatic mode must then carry the truncation
flag that the discard owes, and the frame after it must not. Entering the
threshold-sum mode finds the queue empty, so the target frame takes no
payload bits and has no flag. The commits between 6 and 7 write the new
topology's weights and check, with every cell at its maximum around the
target, that every crossing reads the old latents before it and the new ones
from it on, as ``encoder_b_topology_commits`` does. The limit stays below 48
there, so those crossings are latents frames.

In ``auto_limit_commits`` every crossing from six before the target to six
after it has the same occupancy, between the old limit and the new one, so
the frames before the target go one way and those from it on the other. For
40 crossings after that, three in ten crossings sit one below the limit,
three at it and three one above it. Every planned crossing's expected frame
must have the mode field of the choice, a record pointer of 0 or 0x1FF where
the field is enabled, no truncation flag, and in a record frame the
crossing's own record with zeros above it. The test fails when a mode never
had a frame checked one below, at or one above its limit.

On the RTL of commit c1da57e these cases passed in the team's simulator,
every frame and read equal to the model, with the checkers of the automatic
modes bound. Two columns count the frames in modes 6 and 7 and how many of
them were record frames. The soak tests count the applied commits of those
modes instead.

===================== ==== ========== ======= ================ ================ =========
Test                  Seed Parameters Frames  Mode 6 (records) Mode 7 (records) Wall time
===================== ==== ========== ======= ================ ================ =========
mode_changes          33   defaults   37,391  3,554 (3,554)    3,280 (2,996)    109 s
mode_changes          35   large set  40,025  3,224 (1,648)    3,305 (3,294)    191 s
mode_changes          37   small set  47,788  8,027 (5,624)    7,801 (6,045)    256 s
max_code_modes        34   defaults   26,045  6,028 (0)        244 (244)        72 s
max_code_modes        36   small set  20,085  1,608 (0)        244 (0)          114 s
mode_crosses          62   defaults   122,452 15,149 (6,994)   19,519 (18,731)  305 s
threshold_mode_switch 46   defaults   41,366  1,524 (1,524)    209 (209)        115 s
threshold_mode_switch 47   small set  42,471  1,616 (127)      215 (48)         166 s
threshold_mode_switch 47   large set  42,222  1,626 (678)      228 (228)        157 s
soak                  1    defaults   25,164  one commit       none             141 s
soak_threshold        1    defaults   28,249  none             none             160 s
auto_commits          135  defaults   60,479  14,610 (5,883)   14,651 (5,145)   214 s
auto_limit_commits    136  defaults   11,923  1,975 (1,391)    2,357 (1,224)    94 s
auto_limit_commits    137  small set  11,914  1,945 (791)      2,378 (1,314)    112 s
===================== ==== ========== ======= ================ ================ =========

Wall times are of both passes and the model, one thread each, at a load of
about 20 on 8 cores. The ten soak cases of ``dv/tests/cases/soak_tests.txt``
passed as well (``make soak``, two at a time, 578 s in all), with 21,534 to
28,698 frames each. Five of them applied commits of mode 6 or 7 (seed 65 one
of mode 6, 67 three of mode 6, 68 and 69 one of mode 7, and
``soak_threshold`` seed 72 two of mode 7). In ``auto_commits`` the 46 frames planned against the
discard rules agreed in the model's frames and the block's, among them the
flagged first frame after each commit from the threshold-sum mode and the
empty, unflagged frame of each commit into it. In ``auto_limit_commits``
every commit switched exactly at its target in both directions, and the
frames checked one below, at and one above the limit were 44, 65 and 40 in
mode 6 and 41, 75 and 47 in mode 7 at the defaults (28, 68, 61 and 36, 77,
61 at the small set, where the limit reaches 7). Every expected frame
checked (410 at the defaults) had the choice and the record of the
specification.

With the checking pass in Verilator, in the coverage build of ``make test``
(240 s to build with two jobs), ``mode_crosses`` (542 s), ``auto_commits``
(106 s), ``auto_limit_commits`` (21 s) and the three upset cases that pass
(6 s each, see "Record upsets of the automatic modes") passed as well, and
so did ``mode_changes`` (120 s), ``max_code_modes`` (51 s),
``threshold_mode_switch`` (73 s), ``soak`` (44 s) and ``soak_threshold``
(52 s) at their seeds of ``make test``. The first six cases'
merged data held each of the 148 points of the test plan's list and no
other. ``mode_crosses`` alone hit all 56 bins of ``cg_mode_change``, and
together they hit both frame kinds in both automatic modes, the three
occupancies at the limit and both record upsets, the disagreement 10 times
and the record longer than P 12 times, once for each injection.

Frame CRC tests
---------------

A data frame can carry a CRC-16 of its enabled links in the frame CRC field
(kind 7, entry at 0x0132). The scoreboard compares these frames with the model
word for word like any other, and a back-end monitor in ``mt_conc_tb.sv``
checks the CRC of every data frame on its own. It computes the CRC bit by bit
from the frame on ``m_link_data``, with the field's 16 bits taken as 0, and
compares it with the field. The back end takes a frame over its whole slot,
so the monitor checks every value that ``m_link_data`` shows from the strobe
to the end of the slot, and a frame that changes inside its slot is an error
of its own. At the start of every run the monitor's CRC must give 0xF3FC for
the worked frame of the specification, and 0x84C0 and 0x4685 for one and 13
zero links, or the run stops.

The monitor takes the table of each frame from the tests. Every test hands it
the table it committed, from the frame of the target crossing on
(``activate`` in ``mt_conc_tests.svh``), and the monitor itself returns to
the reset table in the cycle in which rst_n falls. A test knows that its
commit was taken only after the target frame has left, so every frame waits
200 crossings (2,600 cycles) before the monitor checks it, and the rest are
checked at the end of the run. A frame whose enabled links all hold
TRAIN_WORD is a training frame and is not checked, since it carries no CRC. A
frame that a test checks itself (its ``scoreboard_mask``) is left to that
test, unless the test marks it in ``crc_spoiled``, and then its CRC must fail
in some cycle of its slot. Every table a test hands over
must also pass the testbench's own table check (``check_status`` in
``mt_tb_pkg.sv``), so a test that takes a refused table as active fails. The
end of the log gives the monitor's counts, for example::

    frame CRC: 16203 data frames checked (8048 in a low half word, 8155 in a
    high one), 0 training frames, 15737 with the field disabled, 0 spoiled as
    planned, 0 left to the test

The random tables of the testbench enable the CRC field half the time where
it fits, on a half word drawn among those the other fields leave free, and a
disabled CRC field gets any start from 0 to 511. The mode walks, the soak
tests and most other tests therefore run with the field in some of their
tables, and the soak's refused commits include a CRC field that starts off a
half word. ``field_edges`` places the field at bit 0 and on the last half
word like every other kind.

============== ==================================================================
Test           What it checks
============== ==================================================================
crc_positions  the field at bit 0, in the high half of a word below the last, and
               in the last half word of the last enabled link, each twice in a
               mode drawn for the link count, with at least 100 frames at each
crc_out_links  every OUT_LINKS from 1 to MAX_LINKS in a random order, each with
               the field in a low and in a high half word, in a mode whose
               payload fits (best-choice alone at one link), at least 50 frames
               each (also at the large set, up to 14 links)
crc_modes      every mode the build carries twice in a random order with the
               field on, at least 150 frames in each mode and 10 record frames
               in each of modes 6 and 7
crc_training   output link resets alone, a second one inside the training, one
               on the target of a commit that moves the field and brings a new
               TRAIN_WORD and TRAIN_COUNT, and one at TRAIN_COUNT 0. The monitor
               must find exactly the planned number of training frames.
crc_disabled   the field disabled at its start, then off a half word across
               another field, then past the enabled links, each read as
               CHECK_STATUS 0 and committed, then enabled again elsewhere
crc_commits    14 commits under traffic that move the field alone, change
               OUT_LINKS alone, draw a new table, or turn the field off and on,
               30% of them with an output link reset on the target crossing
crc_refused    the field moved over another field, past the enabled links, off
               a half word, and off a half word across another field. Each is
               read in CHECK_STATUS (bits 2, 3, 5, and 2 with 5, by the test's
               own table check and by the model), committed and rejected
               (COMMIT_STATUS 0x10), and the frames keep the field where it was
               until a valid move is committed.
crc_long       20,000 crossings or more in four parts, each after a new table
               with the field on, with a link lost and found in each part, the
               latency of every frame, and at least 20,000 data frames checked
============== ==================================================================

The tests draw their thresholds between two codes at each cell's gain, so
threshold-sum frames carry records with cells and modes 6 and 7 send both
records and latents.

On the RTL of commit a9b1e01 every case of the table passed its scoreboard,
its CRC monitor and its own counts, at the defaults with the checking pass in
Verilator and ``crc_out_links`` seed 183 at the large set in the team's
simulator. The monitor checked these data frames:

============= ==== =========== ============================================
Case          Seed Data frames Also seen
============= ==== =========== ============================================
crc_positions 181  16,203
crc_out_links 182  53,933      at least 363 at each link count and half
crc_out_links 183  70,311      the same with OUT_LINKS 14, at the large set
crc_modes     184  44,677      855 and 4,105 record frames in modes 6 and 7
crc_training  185  4,240       38 training frames, as planned
crc_disabled  186  9,918       8,405 with the field disabled
crc_commits   187  33,577      8 moves, 8 changes of OUT_LINKS
crc_refused   188  12,507      four refusals, COMMIT_STATUS 0x10 after each
crc_long      189  26,456      latency of 64 cycles on 25,279 frames
============= ==== =========== ============================================

The existing cases whose tables or writes changed (``field_edges``,
``bad_table``, ``bc_n_out_links``, ``latent_widths``, ``mode_changes``,
``max_code_modes``, ``check_ranges``, ``i2c_access``, ``i2c_map_edges``,
``auto_refused``, ``auto_commits``, ``threshold_mode_switch``,
``threshold_shrink_p``, ``soak`` and ``soak_threshold`` among them) passed in
the same way. In these Verilator runs ``mt_cfg_rad_checker`` also reported
its frame counter properties ``frame_count_held`` and ``frame_event_counted``
as failed in nearly every cycle, while ``crc_training`` at seed 185 passed
without any failed assertion in the team's simulator (see "Frame counter and
self-check tests"). Once the frame counter checkers kept their own previous
values (merge 8d434d8), the eight cases at the defaults passed whole in
Verilator through ``dv/run_top_test.py``, with the same counts as above.

Frame counter and self-check tests
----------------------------------

The five frame counters count data frames in cycle S + 4, where S is the cycle
of the frame's m_link_strobe, and the model predicts every read of them to the
cycle. The scoreboard therefore checks them like any other register. Beside
it, the checking pass keeps a tally of its own. It reads the expected file
once, and for every byte that a test reads it counts the frames whose flag is
set in the model's frame, counted after the counter's last clear and before
the cycle in which the byte is taken. The tests know that cycle, because every
counter read starts at a planned cycle. Training frames are left out as the
test planned them. A frame can only be judged where the table sends the error
flags field, so the tally gives no value for a stretch without it, and the
tests clear the counters to start a new one.

CRC_MISMATCH counts only upsets, which the model does not see, so the model
always expects 0. The tests flip bits of the output register
(``u_packer.link_data_reg``) themselves, count the flipped frames in the
tally and add that count to the model's value. A flip inverts its bits just
after the rising edge that starts its planned cycle, S or a later cycle of
the slot, and is
released one cycle later. The register then keeps the flipped value until the
next frame loads, as a variable does after a release. The self-check reads
the register in S + 2, so flips made from S to S + 2 must be counted and
later ones must not.

For a flip in cycle S the scoreboard takes the model's values in the flipped
bits, as in the record upset tests, and a later flip leaves the scoreboard's
sample in S alone. The test compares the frame on the link in the cycle of
the flip with the model's frame, and the two must differ in the flipped bits
and nowhere else. Where the flip lies inside the enabled links of a data
frame with the CRC field on, the model's frame must pass the test's own CRC
of the Interface specification ("Frame CRC") and the flipped frame must fail
it. The test marks such a frame in ``crc_spoiled``, so that the back-end
monitor expects its CRC to fail instead of reporting it, and the log shows
each one with its CRC field and the CRC computed. Flips in links from
OUT_LINKS up, in training frames and with the field off are left to the test
alone. The packer's checker is off from two cycles before each flipped frame
for two slots, because it checks the CRC and the frame events of the frames
it sends. The port checker is off for the one edge that sees a flip after S
move m_link_data.

==================== ==================================================================
Test                 What it checks
==================== ==================================================================
frame_counts         the four flag counters in the encoder mode over a link sending
                     zero words and then random words, zero cells, a missing strobe, an
                     off-phase strobe and doubled strobes, and an output link reset with
                     a lost link, zero cells and doubled strobes over its training
                     frames. Then the same without the error flags field, where two
                     reads of LINK_ERR_FRAMES while a link is lost must differ by the
                     number of frames counted between them.
frame_counts_trunc   TRUNC_FRAMES in the threshold-sum mode with P of 100 or less and
                     records of 1.4 x P, a lost link there, the flag owed by training
                     frames with records queued and by a commit that leaves the mode
                     with records queued, training outside the mode, and the mode
                     entered again
frame_counter_whole  each counter read as a pair while it counts in every frame, timed
                     so that the count passes a multiple of 256 between the low byte
                     and the high byte, and the pair must give the count at the low
                     byte. Four counters count at once (a lost link, zero cells,
                     doubled strobes and a flip in every frame), then TRUNC_FRAMES
                     (threshold-sum with records of all 48 cells and P of 69 to 89).
                     The high bytes read 0 before any low byte was read since reset,
                     and a high byte alone keeps the latched value while the counter
                     counts and through a clear.
frame_counter_clears each clear bit alone with junk in the unused bits, a write of the
                     unused bits alone, and clears presented at phases 10 to 2, which
                     wait for phase 3 and meet the count of a frame there, at phase 3
                     itself and at phases 4 and 9, while a lost link and zero cells
                     count every frame, and a clear held by a commit window
frame_counter_reset  a reset while a lost link and zero cells count. No strobe comes
                     from just before the reset until the reads are done, so a read of
                     the high byte that starts in the first cycle after reset and the
                     read of all ten bytes after it must give 0, although a low byte
                     read before the reset had latched a high byte of 1.
crc_self_check       flips of one to three bits in data frames with the CRC field on,
                     anywhere in the enabled links, in the CRC field, in the flags field
                     and in two frames in a row, each counted once, while the flag
                     counters keep the frame's own flags. Flips in cycles S + 1 to
                     S + 11 count only up to S + 2. Flips in links from OUT_LINKS up, in
                     training frames and with the field off count nothing, a flip in
                     the first data frame after training counts, and the field is
                     turned on again at another half word (also at the small set).
==================== ==================================================================

On the RTL of merge a9b1e01 the seven cases passed in the team's simulator,
both passes and the model at one thread each, in 39 to 88 s a case. Every
frame and read equalled the model, and so did every counter value that the
tally could judge (21 to 90 a case). At seed 175 ``crc_self_check`` made 46
flips, 36 of which left a bad CRC on the link, and CRC_MISMATCH counted the 27
of them made by S + 2 (42, 29 and 20 at the small set). In
``frame_counter_whole`` every counter passed a multiple of 256 between its
two bytes and read the count at its low byte, and CRC_MISMATCH counted 3,601
flipped frames in a row. In ``frame_counter_clears`` the held clears met the
count of a frame 12 times in LINK_ERR_FRAMES and 7 times in
ZERO_SUM_FRAMES. The planted bug ``self_check_unqualified`` failed
``crc_self_check`` with the test's own message (CRC_MISMATCH reads 23 after
the training frames, where the frames give 21).

The checking pass in Verilator fails in every top-level case on the frame
counter assertions of ``mt_cfg_rad_checker`` and ``mt_cfg_regs_checker``,
``zero_sum`` included, while the team's simulator passes them. Each checker
takes ``$past`` of a counter inside a generate loop, and in Verilator the
values it reports belong to another counter (CRC_MISMATCH "kept 00, the count
was 01bf" in ``frame_counts``, where only LINK_ERR_FRAMES counts that far).
With those two checkers' messages set aside, the seven cases ran to their end
in Verilator with no other error and the testbench's verdict PASS.
``frame_counter_whole`` and ``frame_counter_clears`` each hit all five bins
of ``cg_frame_count`` there (``crc_self_check`` hit the self-check 27 times at
seed 175).

Checkers under top-level traffic
--------------------------------

Every unit and shared cell has a checker in ``dv/checkers`` that carries its
concurrent assertions and binds itself to the module it watches. The unit
testbenches compile their own checker, and the top-level file list
``dv/tb/top/mt_conc_tb.f`` compiles all of them, so every top-level test runs
with every unit assertion on, in the team's simulator and in Verilator alike.

==================================== =============================================
Checker                              Bound to
==================================== =============================================
mt_conc_port_checker                 ports of mt_conc (instantiated, not bound)
mt_time_base_checker                 mt_time_base (slot phase and token line)
mt_link_aligner_checker              mt_link_aligner
mt_unpack_calib_checker              mt_unpack_calib
mt_normalizer_checker                mt_normalizer
mt_conv_engine_checker               mt_conv_engine
mt_dense_quant_checker               mt_dense_quant
mt_packer_checker                    mt_packer
mt_threshold_sel_checker             mt_threshold_sel (record count, length, cells)
mt_payload_buffer_checker            mt_payload_buffer (occupancy, order, cuts, rows,
                                     whole records of modes 6 and 7)
mt_best_choice_checker               mt_best_choice (ranks, sorted pairs)
mt_stc_repeater_checker              mt_stc_repeater
mt_cfg_rad_checker                   mt_cfg_rad (group copies at their positions,
                                     CHECK_STATUS bits 0, 1 and 4 from the shadow)
mt_cfg_regs_checker                  mt_cfg_regs (write path)
mt_commit_ctrl_checker               mt_commit_ctrl (commit machine)
mt_i2c_target_checker                mt_i2c_target
mt_tmr_reg_checker                   every mt_tmr_reg
mt_sync_checker                      every mt_sync
mt_reset_sync_checker                mt_reset_sync
mt_dice_bit_checker                  a sample of mt_dice_bit cells, see below
mt_ram_1r1w_checker                  every mt_ram_1r1w (addresses, read rules)
==================================== =============================================

The configuration bank holds about 5,800 mt_dice_bit cells. With a checker on
each of them, one run of ``zero_sum`` took four times as long in the simulator
(41 s against 11 s), and in Verilator the build grew from 69 MB to 166 MB of
C++ and the run from 11 s to 129 s. The top-level build therefore defines
``MT_DICE_CHECK_SAMPLE``, which turns off the checker's own bind, and
``dv/tb/top/mt_conc_binds.sv`` binds it to the first and last cell of each of
the seven active groups and to bit 0 of byte 0 of each of the five shadow
arrays (19 cells). Every cell of a group shares its write enable, so the
sample sees each way a cell is written at the top level, a commit load and a
register write. The cell itself is checked whole by ``tb_mt_dice_bit``.

Three checkers were wrong when first bound at the top level, and were fixed:

* ``a_load`` of mt_tmr_reg and ``a_write`` of mt_dice_bit expected a load at
  the edge that releases reset, where ``disable iff`` already sees rst_n high
  but the register still takes its reset value. They now also need rst_n
  sampled high.
* ``a_async_assert`` and ``a_release_not_early`` of mt_reset_sync fired at
  the first edge because the testbench held rst_n low from time 0, which gives
  the asynchronous clear no edge in simulation. The testbench now drops rst_n
  just after time 0.
* The selector's record checks had no reset condition, so they judged the
  random contents of the token line before reset cleared it. They are now
  off while rst_n is low, like the other checkers.

Start state and reset
~~~~~~~~~~~~~~~~~~~~~

Every check is off until the first reset. Each checker keeps a flag, set in
the first cycle that samples rst_n low, and the flag is part of its disable
condition, because before that reset the token line and every unit hold
random values and the specification promises nothing of them. The port
checker likewise counts the core as in reset until rst_n first falls. Within
a run every check is off while rst_n is low, and a check that looks back with
``$past``, ``$rose``, ``$stable`` or ``$changed`` also needs rst_n high in the
cycle it looks back to.

Every other testbench asserts rst_n before the first clock edge, which hides
the start state from most checks. ``tb_mt_prereset`` runs the reset synchronizer,
a voted register and a hardened cell with their checkers for six edges before
rst_n falls, and then checks the asynchronous assertion, the reset values, the
release on the second edge and the loads that follow. These checks fired on
the random start state and were fixed:

============================== ============================ ====================================
Checker                        Assertion                    Cause
============================== ============================ ====================================
mt_sync_checker                a_two_edges                  ``$past`` read the start state at
                                                            the first two edges
mt_reset_sync_checker          a_release_not_early,         ``$past`` and ``$rose`` at the first
                               a_release_not_late           two edges
mt_reset_sync_checker          a_repair,                    chains that disagree in more than
                               a_mismatch_means_differ,     one flop before the first reset
                               a_differ_means_mismatch
mt_formal_reset_sync_checker   a_flip_never_reaches_reset   a random chain compared with a
                                                            random twin
mt_formal_tmr_reg_checker,     a_flip_never_reaches_q       the twin's flag was set by every
mt_formal_dice_bit_checker                                  edge with rst_n high
mt_formal_strobe_checker       a_formal_strobe_at_latency   history_known could start high
mt_formal_strobe_port_checker  a_formal_strobe_port         history_known started low only in
                                                            the proof, so three parameter runs
                                                            from random start states fired at
                                                            their first edges
every unit checker             every check                  off only while rst_n was low
============================== ============================ ====================================

With the checkers of before the fix, ``tb_mt_prereset`` failed in the
simulator at each of three random start states (seeds 1 to 3), on the reset
synchronizer's checks and its twin or the register's twin. In Verilator
(seeds 1 and 2) it stopped at the first edge on the twin of the reset
synchronizer.

With the fix, the checkers were run from random start states in Verilator
(``+verilator+rand+reset+2``, seeds 1 and 2) on the five block testbenches
(``tb_mt_sync``, ``tb_mt_reset_sync``, ``tb_mt_dice_bit``, ``tb_mt_tmr_reg``
and ``tb_mt_prereset``), on ``tb_mt_time_base``, ``tb_mt_threshold_sel``,
``tb_mt_normalizer``, ``tb_mt_conv_engine``, ``tb_mt_dense_quant``,
``tb_mt_unpack_calib``, ``tb_mt_link_aligner``, ``tb_mt_packer``,
``tb_mt_best_choice`` and ``tb_mt_payload_buffer``, and on ``tb_aligner``.
Every run passed with no assertion failed. In the simulator the same
testbenches, the two configuration unit testbenches and the three payload
buffer testbenches passed at seed 1, ``tb_mt_prereset`` passed from X and from
a random start state (``--two-state=random``) at seeds 1 and 2, and the
top-level tests ``zero_sum``, ``reset_mid_traffic``, ``i2c_access``,
``commit_live``, ``out_link_reset``, ``threshold_shrink_p``, ``target_3564``
and ``fast_commands`` passed at seed 1 from a random start state. No checker
fired on the design, so there is no finding to pass on. The configuration unit
testbenches were not run in Verilator, for their build time.

We did not go through every antecedent for unknown values beyond the runs
from X: the unit and block testbenches start from X in the simulator, and none
of their checks fired. A check whose consequent is unknown fails, which is
what we want, and the port checker's ``control_outputs_known`` and
``data_known_after_first_frame`` look for unknown outputs themselves.

Antecedent covers
~~~~~~~~~~~~~~~~~

An implication whose antecedent is never true cannot fail, so every
implication in the checkers has a cover of its antecedent, with the same clock
and disable condition, written with the ``MT_ANTECEDENT`` macro of
``dv/checkers/mt_antecedent.svh``. Each cover counts its hits and prints
``antecedent CHECKER.ASSERTION COUNT`` at the end of the run, and
``make antecedents`` adds the counts of every instance over the simulator's
logs in ``build/``. Verilator printed zero for every cover in our builds,
because it did not run the covers' action, so its builds leave the covers out.

The checkers hold 184 assertions. 22 are invariants without an antecedent
(``a_q_is_majority``, ``a_phase_range`` and the like), and 162 are
implications. 147 of these had a cover for the run below. The 15 of
``mt_payload_buffer_checker`` (9) and ``mt_ram_1r1w_checker`` (6) got theirs
afterwards, and ``tb_mt_payload_buffer`` and ``tb_mt_ram_1r1w`` at seed 1 hit
every one of them (the rarest, ``a_read_during_write_old``, 27 times over the
RAM testbench's instances). Two assertions whose antecedent was the OR of three signals,
the time base's packer flags and the commit machine's control writes, were
split into one assertion a signal, so that each signal's cover shows on its
own. The two record length checks added last, the selector's
``a_chains_agree`` and the payload buffer's ``a_cut_within_record``, came
with their covers, which ``tb_mt_threshold_sel`` (3,002 hits) and
``tb_mt_payload_buffer`` (13,829) reach at seed 1. They were not in the runs
below. ``a_chains_agree`` changed afterwards with the rule that flags a
record whose count and map disagree, and ``tb_mt_threshold_sel`` at seed 1
in the simulator still reaches it 3,002 times on the RTL with that rule.

We ran the unit and aligner testbenches of ``make test``, its block
testbenches but ``tb_mt_ram_1r1w`` (whose checker has no covers) and
``tb_mt_prereset`` in the simulator at seed 1, 20 in all, and the eight
top-level tests above. Every one of the 147 antecedents was hit at least once, so no
antecedent is left that no test reaches, and no test case had to be added for
one. The unit, block and aligner testbenches alone hit 140. The other seven
are the port checker's six and the strobe twin's one, which only the
top-level build compiles, and each top-level test hits them. Two logs of the
top-level tests predate the split of the two assertions above and count the
old names.

The top-level tests alone never hit 12 of the 134 antecedents they compile:
the mismatch and repair antecedents of mt_tmr_reg, mt_dice_bit and
mt_reset_sync (no upset is injected there, while the block testbenches and the
upset campaign inject them), the tag group's change at its position, the
packer's strobe error flag and the tag mismatch event, which the unit
testbenches reach. The rarest antecedents over all runs:

================================================ ===== ==================================
Antecedent                                       Hits  Reached by
================================================ ===== ==================================
mt_cfg_rad_checker.tag_at_position               2     tb_mt_cfg_rad, tb_mt_cfg_rad_modes
mt_commit_ctrl_checker.rejected_target_not_armed 7     tb_mt_cfg_rad,
                                                       tb_mt_cfg_rad_modes, target_3564
mt_cfg_rad_checker.discard_at_load               11    tb_mt_cfg_rad,
                                                       tb_mt_cfg_rad_modes,
                                                       threshold_shrink_p
mt_cfg_rad_checker.align_at_position             16    both configuration testbenches and
                                                       every top-level test
================================================ ===== ==================================

``make antecedents`` writes every count to ``build/antecedents.txt``.

Where the checks are weaker than their names
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

* ``frame_follows_strobe`` (port checker) takes any frame within 64 cycles of
  a strobe, and frames leave every 13 cycles, so it only fails when frames stop.
  The latency of exactly 64 cycles is checked by ``mt_formal_strobe_checker``
  against each token start and by the scoreboard against each strobe.
* ``sda_released_in_reset`` (port checker) gave i2c_sda_oe two edges to fall
  after a reset. The interface specification drops it as soon as rst_n falls,
  so the check now holds at every edge that samples the core in reset.
* ``control_outputs_known`` (port checker) is off while the core is in reset,
  while the specification has every output known from the second edge after
  rst_n falls. The netlist's start from X (``make gate-xstart``) checks that.
* ``a_within_limit`` (dense layer) bounds each latent by 2^LW - 1, which at
  LATENT_WIDTH 9 is the whole range of the field, so it can fail only at
  narrower widths.
* The unit checkers run at the default parameters in the unit testbenches, and
  at the small and large lint sets (MAX_LINKS 4 and 14, ACC_W 14 and 24,
  BUF_DEPTH 4 and 16) only through the top-level cases at those sets.

I2C target tests
----------------

The I2C controller model (``dv/tb/top/mt_i2c_ctrl.sv``) runs whole writes and
reads, and scripts for everything else a bus master can do. A script is a list
of STARTs, STOPs, whole and partial bytes sent and bytes received, each with
the acknowledge it expects. The controller names the register of every byte
read in the stimulus file, so the reference model gives its value, and the
test states where the specification leaves the register pointer after each
script. A later current-address read then shows whether the block agrees.

================ ===========================================================
Test             What it checks
================ ===========================================================
i2c_access       a block written and read back, unused bits, read-only,
                 build and unmapped registers, a current-address read, the
                 address wrap and another device's address
i2c_pointer      the specification's example (a write cut after the high
                 byte leaves the pointer), STOP after the device address and
                 after each register address byte, repeated START after the
                 high byte into a read and after the low byte into a new
                 write, STOP and START inside the device address, inside
                 each address byte and inside a data byte, and the pointer
                 after writes and reads that end at 0xFFFF
i2c_map_edges    reads across the end of every register group and of the
                 map, writes to every read-only register and to one address
                 of every hole, and writes that run through a hole into the
                 next group and over 0xFFFF into the build registers
i2c_other_device each device address one bit away from the target's, as a
                 write of a register and as a read: no acknowledge, no bit
                 driven, nothing written, and a repeated START to the target
                 right after is answered
i2c_reset_cut    a reset in the device address acknowledge, in a 0 bit of
                 ID being read and inside a written byte. i2c_sda_oe must be
                 low 0.1 ns after rst_n falls, between clock edges. The
                 target must ignore the rest of the transfer and answer the
                 next START
i2c_timing       whole transfers with every SDA change exactly 4 cycles
                 after SCL falls or before it rises, and with SCL phases of
                 16 to 48 cycles, and pulses of 1 and 2 cycles on SCL high,
                 SCL low and SDA in every bit of a write and of a read
================ ===========================================================

A STOP or START clocks a bit of its own, because SCL rises before SDA moves.
A byte cut after 7 bits therefore gets its eighth bit from the condition and
is whole, and the specification presents that write 6 cycles after the rise,
before the condition arrives 8 cycles after it. The tests cut a byte after 1
to 6 bits, where the rule that the condition abandons the byte has one
reading. A run on a copy of the testbench that cuts the data byte of
``i2c_pointer`` after exactly 7 bits found the block writing it and moving
the pointer past it, which agrees with the write timing.

In the reset cases the controller gives the cycle in which SCL rises for the
chosen bit, and the test drops rst_n in the middle of the second cycle after
it. The test first checks that the target drives SDA just before, so the
check of the release cannot pass on an idle line. (The port checker allows
two clock edges for the release, the specification none.) From the reset on,
the controller writes no stimulus records and fails any bit that the target
pulls low. A read cut by the reset is checked on the bits sent before it.

Every I2C test but ``i2c_access`` also watches the target's own timing. A change of
i2c_sda_oe seen in cycle c is judged against SCL as it was in cycle c - 1,
and it must lie within the 8 cycles after a fall. The specification gives the
target no SCL output, so there is no clock stretching by the target to test,
and the slow timing stretches only the controller's own phases. START and
STOP keep SDA exactly 8 cycles from the SCL edges in every test.

Two runs on a copy of the testbench showed that these checks can fail. With
pulses of 4 and 5 cycles, which the filter must pass, ``i2c_timing`` failed
on missing acknowledges. With the limit of the timing watch set to 3 cycles,
it failed on changes 6 cycles after the fall.

Every case passed at the default parameters, at seed 1 (``make top-NAME``)
and at its seed of ``dv/tests/cases/top_tests.txt``. Each run also checks
every frame against the model.

================ ===== ============= ======================
Test             Seed  Reads checked i2c_sda_oe changes
================ ===== ============= ======================
i2c_pointer      1     63            356
i2c_pointer      65    63            360
i2c_map_edges    1     211           940
i2c_map_edges    66    214           960
i2c_other_device 1     41            166
i2c_other_device 67    43            204
i2c_reset_cut    1     54            270
i2c_reset_cut    68    57            264
i2c_timing       1     59            246
i2c_timing       69    58            238
i2c_timing       2     61            248
================ ===== ============= ======================

At seed 1 all five also passed in Verilator (``dv/run_top_test.py --sim verilator``), with the
same reads and changes counted, and ``commit_live`` passed there too on the
changed controller. Four runs at the ends of MAX_LINKS also passed, once
each with ``dv/run_top_test.py``: ``i2c_pointer`` (seed 65) and
``i2c_map_edges`` (seed 66) at MAX_LINKS 4, and ``i2c_reset_cut`` (seed 68)
and ``i2c_timing`` (seed 69) at MAX_LINKS 14. They are not in the list of
parameter runs, and the other ACC_W and BUF_DEPTH values were not run.

Upset report tests
------------------

The upset report (field kind 8) sets bit r of a data frame when a hardened
cell of region r had a mismatch in the frame's window. The tests make such
mismatches themselves. Pass B flips one copy of a chosen cell for exactly one
clock edge, and pass A writes an ``upset C R`` record for each region R that
has a mismatch in cycle C, so that the model knows of every flip and gives
the frames, the CRC and the upset counters that go with it. The flip has the
timing of the counter upsets: the copy is forced to its inverted value from
just after the falling edge inside cycle C to just before the rising edge
that ends C, and the cell corrects it at that edge. The first flop of a
reset synchronizer chain is flipped a cycle earlier, because the chain shows
that flip only in the next cycle.

Each upset draws its cell from the region's list with the test's random
generator:

====== ============= ======================================================================
Region Bit           Cells that the tests flip
====== ============= ======================================================================
0      configuration active ALIGN bit 0 and PACK bit 5, shadow MODE bit 0 and GAIN[0] bit 0
1      time base     ``u_orbit``, ``u_phase`` and ``u_locked`` of the time base, the second
                     flop of chain b and the first of chain c of the reset synchronizer,
                     and its settle flop ``settle_a_second_reg``
2      link aligner  lock flag of link 0, run counters of link 6, lock offset of link 11,
                     loss counter of link 3
3      control       the payload buffer's head, the packer's ``u_train_left``, the I2C
                     target's state, the commit machine's armed flag, one event counter,
                     and the configuration unit's ``u_report_upset`` and ``u_region_upset``
====== ============= ======================================================================

No test flips two cells of one region in one cycle. Two flips of the reset
synchronizer's chains in one cycle would move its vote, which a single
upset cannot do.

Two more synchronizer flops are flipped only where a test names them: the
first flop of chain a and the first settle flop of copy b,
``settle_b_first_reg``, whose flip is a mismatch in its own cycle and the
next. A chain flop's mismatch is written as ``upset C 1 chain``, so that the
model can drop it in the settle window. The testbench leaves it out of its own
check there too, from the first cycle after reset for two cycles. The
synchronizer's bound checker allows no chain mismatch in two cycles running,
so no test puts chain mismatches in both cycles of one window.

Beside the scoreboard, the testbench checks the report of every data frame
against the plan, from the specification's windows alone. A data frame with
strobe S takes the regions planned from cycle S' - 6 to S - 7, where S' is
the strobe of the previous data frame, or from the first cycle after reset
for the first data frame after a reset. The test names the training frames it
causes, and their windows go to the next data frame. The frame is judged with
the CRC monitor's table of that frame, so frames with the field disabled are
left alone and the first frame of a commit is judged by its new table. Each
test then requires a number of data frames with a region set, and that every
planned flip was made. Where a test reads UPSET_CONFIG_COUNT and
UPSET_CONTROL_COUNT, it also checks them against the plan: one count per
cycle with a region 0 mismatch, and one per cycle with a mismatch of regions 1
to 3.

A late synchronizer chain is made at a release of rst_n. Its first flop is
held at 0 through the first edge that samples rst_n high, so its second flop
rises one edge after the other two chains. No record is written, since the
specification ignores that mismatch.

==================== ====================================================================
Test                 What it checks
==================== ====================================================================
report_capture_edges one flip of each region 8, 7 and 6 cycles before a frame's strobe,
                     each with quiet frames around it: the first two go to that frame,
                     the third to the next one. The upset counters are read at the end.
report_two_regions   two regions in one window in different cycles, two regions in one
                     cycle, all four in one cycle, and one region twice in one window,
                     four times each
report_training      three output link resets at the table's TRAIN_COUNT (2 to 6), each
                     with flips in the windows of the first and the last training frame,
                     in the last cycle of the first data frame's window, and in the last
                     cycle of the data frame before the reset. The first data frame after
                     the training reports the first three.
report_disabled      eight flips with the report field disabled, which leave every frame
                     as without them and are counted. A commit then enables the field,
                     with flips in the last cycle of the window of the frame before the
                     commit's first frame (not reported), in the cycle after it
                     (reported in the first frame) and one slot later.
report_sync_late     a late chain at the power-up release and at a later reset:
                     UPSET_CONTROL_COUNT reads 0 after both, and the first data frame
                     after power-up, which carries the field, reports nothing. A flip of
                     the time base afterwards is reported and counted.
report_reset_start   the first 40 data frames after power-up, from random start values,
                     with the field enabled from the first data frame on: the reset
                     table, the report entry (and the CRC on a fifth link where MAX_LINKS
                     allows it) written before the first strobe and committed for
                     crossing 0. Two flips just before a later reset are lost with the
                     frame that would have taken them, and four flips after a new commit
                     are reported (also at the small set, in the team's simulator).
report_counts        24 cycles with one to four regions each, read in UPSET_CONFIG_COUNT
                     and UPSET_CONTROL_COUNT, then each counter cleared on its own, and a
                     flip of each region counted again
report_settle_window synchronizer flips around three releases, with the field on from
                     the first data frame after power-up. At power-up a chain mismatch in
                     the first cycle after reset r is dropped, and a first chain flop
                     flipped in r + 1 shows in r + 2 and is reported and counted. Later
                     a first settle flop straddles the end of a frame's window (two
                     frames, two counts) and a chain flop is flipped alone. At a second
                     release a first chain flop flipped in r shows in r + 1 and is
                     dropped, and a first settle flop in r + 3 counts twice. At a third
                     a first settle flop flipped in r counts twice.
==================== ====================================================================

The report field and the frame CRC are enabled in the tables of these tests,
except where the test says otherwise. The tables are drawn like those of the
CRC tests, in a mode that fits the build.

The cover group ``cg_report`` of the top level samples each region's bit in a
data frame, two regions in one frame, and a data frame that reports a region
held in the accumulator while a training frame passed its field capture.

On the RTL of commit 00f8ea5 every case of the table passed, at the defaults
with the stimulus pass in the team's simulator and the checking pass in
Verilator, and ``report_reset_start`` seed 208 at the small set with both
passes in the team's simulator. ``upset_counters`` seed 61 passed as well,
with its nine flips read by the model from their records. The testbench's own
check judged these data frames with the field enabled:

==================== ==== ======= ============ =================== ===============
Case                 Seed Upsets  Data frames  With a region set   Bits 0 to 3 set
==================== ==== ======= ============ =================== ===============
report_capture_edges 201  12      317          12                  3, 3, 3, 3
report_two_regions   202  40      219          16                  9, 8, 10, 9
report_training      203  12      213          6                   3, 3, 3, 3
report_disabled      204  11      431          2                   1, 0, 0, 1
report_sync_late     205  1       709          1                   0, 1, 0, 0
report_reset_start   206  6       645          4                   1, 1, 1, 1
report_counts        207  63      986          25                  13, 16, 15, 16
report_reset_start   208  6       644          4                   1, 1, 1, 1
==================== ==== ======= ============ =================== ===============

In ``report_sync_late`` and ``report_reset_start`` the first data frame after
power-up carried the field and was judged. ``report_training`` seed 203 also
ran with both passes in the team's simulator. Its scoreboard and checks
passed there, but the configuration unit's checker failed
``report_clear_after_reset`` at the first clock edge, where upset_report
still shows the random start state that the synchronous reset clears at that
edge. The check now takes the first reset edge as sampled in its antecedent,
and ``report_modes`` seed 192, which failed the same way, passed in the team's
simulator with the corrected check.

Pattern generator and snapshot tests
------------------------------------

The pattern generator replaces the words of chosen links at the aligner's
capture, and the snapshot buffer records input words or output frames. Both
are predicted by the model from the specification (``mtmodel/pattern.py`` and
``mtmodel/snapshot.py``), so the scoreboard checks every frame and every byte
read from the two windows like any other. The tests load the patterns and
read them back over I2C, commit the pattern group, and read GEN_ERROR_COUNT,
PATTERN_STATUS, the snapshot status registers and the entries.

A slot in which the generator does not own the memory stages zero words,
flagged as staged for a wrong number, and the search sees them on the first
crossings after a commit that hands the memory to the generator. The model
predicts them, so the cases of ``mt_conc_tests_pattern_switch.svh`` switch
enabled links under showers and the scoreboard checks the relock frame by
frame. The older cases still switch links in two commits, first disabled in
LINK_ENABLE at LOCK_N 5 and then enabled. The words of an entry that no slot
has staged since reset, and those of a memory word never written, stay open,
and the model runs the aligner with three fills of their bits and refuses a
stimulus whose frames depend on them.

The switch cases also check four rules of the specification themselves. A
restarted link searches from T + 3 and needs three quiet crossings and a run
of LOCK_N, so at every slip its frames from T + 1 to T + max(LOCK_N, 3) + 1
have the link error flag. Its lock flag is cleared on T + 1, and LINK_LOCKED
read on T + 2 shows it clear at every LOCK_N. After a switch to the
generator the test knows every captured word, so it runs the search of the
specification over the stored stream and checks the link error flag of
every frame and the LINK_LOCKED read after the switch against it. This
includes links that never lock because the stored words hold a copy of
their header. After a switch back to the deserializer the frames up to
T + 40 are left to the scoreboard, and from T + 40 on every enabled link
delivers again. A switch that hands the memory to the generator adds exactly
one to GEN_ERROR_COUNT, for T + 1. The first switch of each case is placed
so that the tag of T + 2 is 1, which follows the zero word's tag 0 at slip
0, so a design that counted T + 2 could lock a crossing early and is caught.

A flip of the pattern memory is made by pass B on the memory's array through
one path define (``MT_PATTERN_RAM_ARRAY`` in ``mt_conc_tb.sv``), in a cycle at
slot phase 0, and pass A writes a ``pattern_flip`` record for it. No slot's
read of an entry straddles a phase 0 cycle, so the model needs no margin.

====================== ==================================================================
Test                   What it checks
====================== ==================================================================
pattern_lengths        every PATTERN_LENGTH code in a random order on two or three links,
                       each with slips 0, 1, 8 and 31 in turn, the header replaced and as
                       stored (80% of the stored words carry a marker and a tag)
pattern_mix            four to eight links on the generator beside links on the
                       deserializer, one of which is lost and found again
pattern_switch         links added and removed by commits under showers, slips changed
                       with the relock, then a length change and a header change alone
pattern_crossing_reset two crossing resets off the wrap, a missing strobe, and the wrap
                       with a crossing reset on it, with GEN_ERROR_COUNT read after each
pattern_parity         a flipped bit of a stored word and of a parity bit, flagged on
                       every replay, then the words written again with the sources off
pattern_refused        window reads whose row is read in cycle 0 and 1 of a target token
                       that hands the memory to the generator and back, refused writes,
                       PATTERN_STATUS bit 1 and its clear, single and burst reads and
                       writes of unmapped bytes (and of 0x0BFF) with and without the
                       generator, each followed by PATTERN_STATUS and a mapped byte, a
                       read that starts in the first cycle after reset, and a reset in
                       the middle of a snapshot capture
snapshot_triggers      refused pairs of source and kind, each kind of each source with
                       POST 0 and 15, a training frame found by its crossing number, a
                       manual trigger with the arm, arming again while armed, a window
                       read while armed, and a trigger in the cycle of a stop
pattern_self_test      all 16 entries of all links loaded and read back, every link on
                       the generator, the output frames captured and read back
pattern_long_encoder   20,000 crossings with every link on the generator, mode 0, CRC on
pattern_long_threshold the same in the threshold-sum mode
pattern_live_switch    two to four enabled links switched to the generator at slip 0 with
                       the header replaced, back to the deserializer, to the generator
                       with the header as stored, and back, each under showers
pattern_live_slip      the same at random slips from 1 to 31
pattern_live_all       the same with all twelve links
snapshot_trigger_end   a manual trigger applied in cycle 7 of a token, in which its input
                       entry ends, taken by the next entry, and one cycle earlier, taken
                       by that entry
====================== ==================================================================

The stimulus pass and the model ran for the first eight cases at their seeds
of ``dv/tests/cases/top_tests.txt`` in the simulator (see the results below).
The checking pass needs the block's generator and snapshot buffer, and the
flip path is checked against the memory's instance names once they are in
the design. The planted bugs ``prediction_unchecked``, ``snapshot_post_overrun``
and ``parity_unchecked`` and the cover points of the new features wait for
the same design, since their rows and bins name its lines and signals.

Header copies in the payload
----------------------------

A copy of the header inside the payload that follows like the header must
never be delivered in its place (doc/interface.rst, "Lock and loss"). The
tests build such a copy from the charge code 0x40 | (t << 3) | m of cell 4j,
whose bits 6:3 read as a marker and the tag t, so the copy sits 4 bits below
the word boundary and follows on exactly the crossings on which the header
does. While both follow, no crossing is quiet and the link stays unlocked and
flagged. The cases also cover a header bit error during the search, a copy
that misses a crossing or starts to follow late beside one header error, a
copy that follows before the headers do, and a copy that starts beside a
lock.

The six top-level cases run the front end at the reset settings with random
cells and a repeater table, so that every link's cells can be read. Besides
the scoreboard, each case runs the lock rule of the specification over the
words the block captures and checks the cells and the link error flag of
every frame, and LINK_LOCKED and TAG_MISMATCH_COUNT in the cycle in which
each read takes them. Each case also states what every link must show from a
given crossing on (zero cells with the flag, a lock at the boundary with the
cells as sent, or a lock on the copy with the copy's cells), and fails when
too few frames, words or locks were checked.

================== ==== ===========================================================
Test               Seed What it checks
================== ==== ===========================================================
lock_copy          341  Copies from crossing 0 on link 4 at boundary 6 and on two
                        links at boundaries 4 (copy at offset 0) and 7 to 31 keep
                        their links unlocked. A copy that stops lets its link lock
                        at the boundary, and one that comes back drops the lock on
                        its seventh crossing. A copy that misses one crossing keeps
                        its link unlocked, and one that misses two lets it lock
                        until the copy has followed seven times. After an input
                        link reset the copied links stay unlocked, and each locks
                        at its boundary once its copy stops.
lock_copy_pattern  342  One link on the generator, PATTERN_SLIP 12 and
                        PATTERN_LENGTH code 3, with the copy at offset 8 in every
                        entry, stays unlocked after the commit and after an input
                        link reset. With one entry without the copy it still has
                        no three quiet crossings in a row. With two such entries in
                        a row it locks, because the copy then follows on six
                        crossings at most.
lock_copy_error    343  One header bit error on the first, the second or a later
                        counted crossing of a search beside a counting copy, on
                        link 0 at boundary 21, link 7 at 24 and two links at 4 to 7
                        and 8 to 31, at LOCK_N 1, 3 and 7. The search follows an
                        input link reset, or a lock lost to LOSS_N header failures.
                        No link locks until its copy stops.
lock_copy_early    344  After an input link reset the headers of the copy links
                        come back on a crossing c1, max(LOCK_N, 3) + 2 to
                        max(LOCK_N, 3) + 12 crossings after the reset. Each link
                        locks on its copy, delivers the copy's cells up to c1 + 5
                        and drops the lock on c1 + 6. One link's headers stay away,
                        so that LINK_LOCKED shows it locked. LOCK_N 7, 1 and 3.
lock_copy_follower 345  Copies start to follow beside links locked at their
                        boundary, and each lock drops on the seventh crossing of the
                        copy's run. A copy that misses every seventh crossing keeps
                        the lock until it follows seven times. LOCK_N 3 and 7. On the
                        generator (length code 4, the copy in entries 4 to 15) the
                        link locks on entry 2 and drops the lock on entry 10 of every
                        replay.
lock_copy_miss     346  The counting copy on link 0 at boundary 21, link 7 at 24 and
                        two links at 4 to 7 and 8 to 31 misses the first counted
                        crossing of each search and one crossing deep in the
                        saturated tie, and the header loses its marker one or two
                        crossings later. Searches after reset, an input link reset
                        and a lock lost to LOSS_N failures, at LOCK_N 1, 2 and 3,
                        and one link restarted onto stored generator words whose
                        entry 0 lacks the copy's marker and entry 2 the header's.
                        No link locks until its copy stops, and a LINK_LOCKED read
                        five crossings after each deep miss shows the copy links
                        unlocked. The payload cells are zero during the searches,
                        so that no stray offset ties a leader.
================== ==== ===========================================================

The generator cases draw the random bits of the stored words until no other
offset qualifies on two crossings in a row, so that the lock crossings do not
depend on the payload.

The aligner testbench (``tb_aligner``) checks every case against its own
model of the rules and against a plan of each link's state, crossing by
crossing:

=================== ===================== ===================================================
Case                Runs (LOCK_N)         What it checks
=================== ===================== ===================================================
counting_copy       9 (1, 3, 7)           a copy at boundaries 4 to 31 that follows on every
                                          crossing: no link locks
copy_breaks         9 (1, 3, 7)           the copy's tag fails once: the header leads alone
                                          on the copy's two failed crossings and the one
                                          after, locks there once its run has reached
                                          LOCK_N, and the copy drops the lock on its seventh
                                          crossing
late_copy           3 (1, 3, 7)           at boundaries 0 to 3 the copy reads as offset
                                          28 + k one crossing later and has a run of 2 from
                                          the header's third crossing, so only two crossings
                                          are quiet and the link never locks
copy_after_reset    3 (1, 1, 2)           a copy at offset 0 that follows on crossing 1
                                          only, before the search counts: the lock goes to
                                          the header at boundary 4
copy_bit_error      27 (1, 3, 7)          one header bit error at search position 0 to 8
                                          beside a counting copy at boundaries 4 to 31, in a
                                          search from reset, after an input link reset and
                                          after LOSS_N (2 to 4) failures: no lock while both
                                          follow, and a lock to the header two crossings
                                          after the copy ends
copy_before_headers 9 (1, 3, 7)           a copy from reset and headers from crossing 9 to
                                          12: a lock on the copy, dropped on the header's
                                          seventh crossing, then a lock to the header once
                                          the copy ends
copy_beside_lock    9 (1, 3, 7)           a copy that starts beside a locked header drops
                                          the lock on its seventh crossing, and the header
                                          locks again once the copy ends
copy_misses_once    16 (1 to 7)           the copy misses one crossing x and the header
                                          fails once on x + 1 or x + 2, with x on the first
                                          counted crossing or deep in a saturated tie, at
                                          boundaries 4 to 31, in searches after reset, an
                                          input link reset, a loss and a follower drop: no
                                          lock until the header locks on the third crossing
                                          after the copy breaks
copy_starts_late    12 (1 to 6)           the copy first follows on the second counted
                                          crossing and the header fails on the third: no
                                          lock while both follow
header_fails_twice  9 (1, 3, 7)           two header failures one or two crossings apart
                                          beside the copy: the copy leads on three quiet
                                          crossings and locks when its run has reached
                                          LOCK_N, and the header's seventh crossing drops it
lock_bound          14 (1 to 7)           clean headers lock exactly on c0 + max(LOCK_N, 3)
                                          + 1, from reset, after a restart onto a new
                                          stream, after zero words and after a missing
                                          strobe
restart_before_lock 8 (3, 1, 2, 7)        a restart onto a new stream with the same headers
                                          on c0 + 4, where the other links lock up to
                                          LOCK_N 3: the restarted links lock as if c0 were
                                          c0 + 4
=================== ===================== ===================================================

The aligner's unit testbench (``tb_mt_link_aligner``) runs the copy on all
twelve links. Its copy breaks once, and the header locks on the only three
quiet crossings (unless a payload offset qualifies twice in a row among them)
and keeps the lock until the copy's run reaches 7. At LOCK_N 1, 3 and 7
it adds a header bit error on crossing j of the search on link j beside the
copy, a copy that starts beside a good lock, and headers that start beside a
copy the link has locked to. At LOCK_N 1, 2 and 3 the copy on every link
misses one crossing, on the first counted crossing after an input link reset
or nine crossings into a saturated tie, and the header loses its marker one
or two crossings later. Each link stays unlocked and flagged until the
header locks two crossings after the copy ends. Its own model follows the rule, and each lock
and drop of these cases is also checked against a replay of the rule over
the offsets that qualified, as is the lock bound wherever no other offset
qualifies on the first counted crossing or twice in a row. The generator's
unit testbench (``tb_mt_pattern_gen``) runs a lock model of its own on the
words it expects at the capture, and checks every link's lock flag, delivery,
error flag, cells and tag at every token, and the lock bound after each
restart onto a new stream. Its stored copy of the header holds every link
unlocked and flagged with 16 entries, lets the header lock with 2 entries,
where the copy fails on every other crossing, and drops the lock when the 16
entries come back. Stored entries whose copy misses one crossing, with a
stored header error one or two entries later, keep every link unlocked and
flagged in the search after a switch to the generator and after a slip
change, at LOCK_N 1, 2 and 3. The testbenches take the search step of their
models from one package (``dv/tb/mt_lock_rule_pkg.sv``). The model's tests (``dv/model/tests/test_aligner.py``)
pin the same rule with hand-worked expected values: one header error beside
a counting copy at LOCK_N 1, 3 and 7, a copy that follows before the
headers, the drop on a run of 7 and not of 6, the lock bound, two header
failures in three crossings, a copy that misses one crossing beside one
header error at LOCK_N 1, 2 and 3, a leader change at a run of 2 that
restarts the quiet count, and stored entries whose copy misses the first
counted crossing after a switch.

The first five top-level cases and the cases ``copy_bit_error``,
``copy_before_headers``, ``copy_beside_lock``, ``header_fails_twice`` and
``lock_bound`` of ``tb_aligner`` fail on the aligner of commit 0db7863, which
locked to the single longest run. ``lock_copy_miss`` and, at LOCK_N 1 to 3,
``copy_misses_once`` and ``copy_starts_late`` fail on the aligner of commit
5cbb9fc, whose quiet count went on when another offset led. There the copy
led the third of three quiet crossings after two that the header led, and
its cells went out unflagged for about six crossings per miss.

``mt_link_aligner_checker``, bound in the top-level tests and in the three
testbenches above, steps the runs and the quiet count itself from the unit's
qualify register and finds the leader with a scan of its own, apart from the
unit's trees. It keeps the offset that led each link's last quiet crossing
itself, and does not use the unit's first bit to step the count. It checks
every lock decision:

=========================== =========================================================
Assertion                   Check
=========================== =========================================================
a_runs_count                every decision that drops no lock leaves the runs as the
                            checker steps them, locked or not
a_runs_only_counted         a crossing without its three valid words, or with a
                            restart onto a new stream, leaves every run at 0
a_quiet_count               a search that does not lock leaves the number of quiet
                            crossings in a row led by one offset, up to 3, in the
                            quiet count
a_quiet_first               the first bit is set exactly when the quiet count is
                            nonzero and the last quiet crossing's leader has a run
                            of 1
a_lock_to_leader            a search locks exactly when its quiet count reaches 3 with
                            the leader's run at LOCK_N, and to the leader
a_tie_stays_unlocked        no lock while two offsets share the highest run
a_second_run_stays_unlocked no lock while two offsets have runs of 2 or more
a_lock_clears_counts        a lock clears the loss count and the quiet count and keeps
                            the runs
a_quiet_zero_while_locked   the quiet count is 0 while the link is locked
a_drop_rule                 a locked link drops its lock exactly at LOSS_N failures or
                            when the run of another offset reaches 7
a_drop_clears_runs          a dropped lock clears every run
=========================== =========================================================

Its covers ``c_quiet_broken`` (a quiet count of 2 broken before the lock) and
``c_follower_drop`` (a lock dropped beside a second follower) show that the
tests reach both new ways out of a search and a lock, and ``c_new_leader``
and ``c_new_leader_run_two`` that quiet crossings change leader, also at a
run of 2, where only the first bit tells the two apart. In the simulator
they were hit 147 and 75 times in ``tb_mt_link_aligner``, 375 and 260 times
in ``tb_aligner`` and 1,379 and 294 times in ``tb_mt_pattern_gen``.

Deliberate test bugs
--------------------

To show that the bound assertions fire under top-level traffic, we plant a bug
in a copy of ``rtl/`` and run one top-level test against the copy. The test
must fail, with the named assertion among its errors. The bugs are listed in
``dv/tests/cases/planted_bugs.txt`` and never touch the design itself.
``make test-planted`` runs them in the team's simulator, as part of
``make test``, and ``dv/run_planted_bug.py --bug NAME --sim verilator`` runs
one in Verilator, which stops at the tenth failed assertion.

The stimulus pass and the reference model of a planted bug run as in any
top-level case, but the checking pass ends as soon as the row's named check
has fired. The runner reads the simulator's output as it comes and ends the
simulator's process group at the first line that the verdict counts. For an
assertion that is a line naming its scope (``.fire_disarms``), and for a
``check`` row a ``MISMATCH test`` line of the row's test that holds the row's
text. The log then closes with a line from the runner saying where it ended
the run. A row passes only on such a line. A run that ends without one, a
failed build and a time-out still fail. We do not end the run at its first
error of any kind, because in eight of the rows the named check comes after
another error (see "Budget"). A unit testbench row still runs to its end.

======================= ================================== ===================== ====================
Bug                     Change                             Test                  Assertion
======================= ================================== ===================== ====================
token_before_lock       tokens start before the slot phase zero_sum              a_start_phase
                        locks (``tok_start = phase_zero``)                       (token line)
commit_stays_armed      the commit machine stays armed     zero_sum              fire_disarms
                        after it fires                                           (commit machine)
relock_after_two_slots  the time base relocks after two    relock                a_formal_strobe_port
                        slots with one strobe at the same                        (port checker)
                        other phase, not four
record_count_unchecked  the selector's record takes the    record_length_upset   the test's own check
                        count chain's count instead of the                       of the later records
                        map's population count                                   and flags
count_map_unflagged     the payload buffer never sees a    record_count_map_flag the test's own check
                        count and length that disagree                           that a disagreeing
                        (``disagree = 1'b0``)                                    record is flagged
auto_disagree_uncut     the buffer cuts a record of the    auto_upset_disagree   the test's own check
                        automatic modes only when it is                          that the record is
                        longer than P, not when its count                        cut to no cells
                        and length disagree
auto_cut_unflagged      the packer leaves the truncation   auto_upset_long       the test's own check
                        flag clear in a record frame whose                       of the frame's
                        record is cut                                            truncation flag
self_check_unqualified  the output self-check counts a     crc_self_check        the test's own check
                        mismatch without its checked flag,                       of CRC_MISMATCH
                        so also in training frames and
                        with the CRC field off
report_wrong_region     the time base's stage-1 report bit report_capture_edges  the test's own check
                        takes the aligner's mismatch                             of each frame's
                        instead of the time base's                               report
report_lost_in_training training frames clear the report   report_training       the test's own check
                        accumulator like data frames                             of each frame's
                                                                                 report
queued_map_unchecked    the buffer still cuts a queued     tb_mt_payload_buffer  the testbench's own
                        record to its map count, but                             check of the frame's
                        leaves the map count out of the                          truncation flag
                        record's and the frame's flag
======================= ================================== ===================== ====================

A bug whose test is a unit testbench (a name starting with tb\_) runs that
testbench on the copy of rtl/ in the team's simulator, with its file list's
other files taken from the repository. ``queued_map_unchecked`` is the only
one. Its top-level counterpart would be a case that flips a map bit of a
queued record, which the top-level tests do not have yet.

Five of them are caught by the test itself rather than by a bound assertion,
because the checker of the flipped unit is off around each flip. The two
report bugs are caught by the testbench's check of the report against its
windows, and also by ``report_follows_regions`` of the configuration unit's
checker (wrong region) and ``a_report_field`` of the packer's checker (lost in
training). Both were caught in the team's simulator on the RTL of commit
00f8ea5. Their rows
name the text of the test's mismatch message (``check`` in the table's last
column). In ``self_check_unqualified`` the packer's checker also fires on the
frames that carry no flip.

Verilator builds
----------------

``make test`` runs the checking pass of every top-level case at the
defaults in Verilator, from one build of the testbench with the block and
every checker bound, and most unit, block and aligner testbenches from a
build of their own. ``make regress`` builds the testbench once more for each
parameter set of its list (see "Continuous integration"). ``make verilator-all`` builds and runs every unit, block and aligner
testbench in Verilator, outside ``make test``. The generated C++ is compiled
with clang++, because g++ 12 ran out of memory on the configuration bank.

The configuration bank sets the size of every build that holds it. Verilator
inlines all 6,114 instances of the top-level testbench into one class, so each
of the 5,855 hardened cells is written out on its own, with about 15
statements (three copy flops, vote, mismatch, next state, the settle pass and
a random reset for each variable) under names of about 150 characters. At the
default parameters the build writes 92 MB of C++ in 114 files with a 7.6 MB
class header, and about two thirds of those bytes name a cell of the bank.
This was measured on a machine at a load of 30 to 45, with ``make -j2``:

=================================== =========== ==========================
Step                                CPU         Wall
=================================== =========== ==========================
Verilator                           1.3 min     1 min 15 s
clang++ (-O1 fast, -O0 slow code)   15.0 min    29 min
=================================== =========== ==========================

The clang++ time follows the number of statements rather than the bytes, and
every file also pays 2 to 3 s of CPU to load the precompiled header with the
class of all 50,000 flattened variables. Split by class (in the trial below,
where the bank has classes of its own), the bank took 36% of the compile, the
testbench's test classes 27%, the rest of the block with its checkers 25%,
and the runtime library, headers and link the rest.

Every Verilator build reads ``dv/verilator.vlt``. It marks the ``bit_mismatch``
vectors of ``mt_cfg_array`` and ``mt_cfg_copy`` as public, so they stay
variables. Without that, Verilator folds the copy compares of all cells, which
feed the upset counter through the ``mismatch`` outputs, into one C++
expression of about 24,000 lines, and the two files that held it at -O1 took
18 minutes of compile on their own.

Three ways of splitting up the code of the bank were tried, and none is used:

- ``no_inline`` of ``mt_dice_bit`` and ``mt_tmr_reg`` gave 67 MB of C++,
  but every cell still got its own functions. Verilator 5 orders the logic of
  all instances together and writes each instance's code with its port
  connections substituted (``d`` becomes the vote of the matching shadow cell,
  ``we`` one bit of the commit token), so no two instances have the same
  function and none are merged. The OR of all mismatch outputs moved into the
  ``d`` input of one ``mt_tmr_reg`` as a 6 MB function.
- The same with the cell ports ``d``, ``we`` and ``rst_n`` public merged
  21,195 functions, but one function per cell remained, which holds its port
  assignments, and the calls and per-instance objects added back as much: 85
  MB in all.
- ``no_inline`` of ``mt_cfg_array`` and ``mt_cfg_copy``, each with one
  instance, gave 71 MB and a 1.1 MB top-level header and kept every force and
  bound checker working (``upset_counters`` passed). The compile took 14.0
  instead of 15.0 CPU minutes, but ``encoder_long`` took 92 s of CPU instead of
  68 s, at a slightly higher load. A test build runs many cases, so this was
  dropped.

``--output-split-cfuncs`` does not help either, because the compile time of a
file did not follow the size of its largest function. Hierarchical Verilation
was not tried. The top-level testbench forces cells of two active groups and
binds checkers into every group and shadow array, so only the shadow bank
(``mt_cfg_regs``) could be a hierarchical block, and it would be compiled as
before, in a build of its own.

Test builds compile the fast code at -O1 (``VERILATOR_OPT``) and the settle
and constructor code at -O0, and so do coverage builds
(``VERILATOR_COVERAGE_OPT``). At -O1, ``encoder_long`` seed 1 (398,426
cycles) took 68 s and ``threshold_long`` seed 40 took 114 s of CPU. -O0 for
the fast code cuts the compile by about a third (9.4 instead of 14.0 CPU
minutes in the trial configuration above), but the model then runs several
times slower: ``zero_sum`` (140,883 cycles, with a planted bug) took 386 s
of CPU, about 16 times as much per cycle as ``encoder_long`` at -O1. A build
serves many runs, so -O1 is the cheaper choice. Mixes of the two were not
measured.

The coverage build of the top-level testbench goes one step further and
compiles its fast code at -O2 (``VERILATOR_COVERAGE_OPT``), since it serves
every case at the defaults. We built it both ways with two compile jobs and
ran the same cases on each build, with the stimulus pass, the model and the
checking pass, at a load of 10 to 16 on the shared machine:

=========================================== ============= =============
Run                                         -O1           -O2
=========================================== ============= =============
build with ``zero_sum`` (seed 3) after it   777 CPU-s     1,065 CPU-s
``zero_sum`` (seed 3) on the finished build 71 CPU-s      50 CPU-s
``threshold_long`` (seed 40)                191 CPU-s     161 CPU-s
=========================================== ============= =============

The build costs about 290 CPU-seconds more, and a short case saves about
20 CPU-seconds and a 20,000-crossing case about 30, so the build pays for
itself after some fifteen of the 117 cases at the defaults. The test
builds of ``make regress`` (``VERILATOR_OPT``) stay at -O1, because each of
them serves about a dozen cases.

The unit, block and aligner testbenches are the exception. Each of their
coverage builds serves one run of a few seconds, so ``make test`` compiles
their fast code at -O0 as well (``VERILATOR_TB_COVERAGE_OPT``). The C++ is
the same, so the coverage points are too. For ``tb_mt_packer``, measured with
``/usr/bin/time -f "%e %U %S" make cunit-tb_mt_packer VERILATOR_JOBS=2`` at a
load of about 20, build and run took 48.9 CPU-seconds at -O1 and 39.1 at -O0,
with the run itself going from 0.1 to 1.0 CPU-seconds.

Most of the C++ of a testbench build is the testbench itself. Verilator
inlines every call of a testbench function or task, so in ``tb_mt_packer``
the checker ``expect_word`` is written out 27 times and ``reference`` 10
times, each copy with its own locals, inside the coroutines of the test
sequence. A ``public`` or ``no_inline`` line in ``dv/verilator.vlt`` does not
stop this in Verilator 5.052 (``no_inline`` is unsupported for tasks and
functions there, and a public function cannot return more than 64 bits), so
only the ``/*verilator no_inline_task*/`` comment in the testbench source
would.

The top-level builds write their C++ in files of up to 150,000 statements
(``--output-split`` in ``dv/run_top_test.py``), which gives 72 files instead
of 114, so fewer compiles load the header. With -O0 fast code that build took
1.5 minutes in Verilator and 7.0 minutes of clang++ CPU, 8.5 in all against
16.3 for the build at -O1 with the default split. The split was not measured
on its own, and not at -O1.

The top-level builds also group the small files into eight compiles
(``--output-groups 8``). The 30 files of fast code and the three largest of
slow code stay on their own, and the other 53 files of slow code become four,
each of which loads the precompiled header once. The coverage build followed by ``zero_sum`` (seed
3) took 1,012 CPU-seconds before and 916 after, both built at the same time
with two compile jobs at a load of 25 to 30::

    /usr/bin/time -f "%e %U %S" python3 dv/run_top_test.py --test zero_sum --seed 3 \
        --coverage --sim verilator --stim-sim-cmd "$(SIM_TEMPLATE)" \
        --sim-dut-opts "$(SIM_DUT_RANDOM)" --verilator-opt=-O1 --lean-bring-up \
        --build-jobs 2 --build build/top

The fast code is compiled as before, so the cases run at the same speed.
The checking pass of ``zero_sum`` took 37.4 and 43.2 CPU-seconds in two runs
of the new build against 31.5 and 42.7 in the old one, ``encoder_b_long``
(seed 81) 104.0 against 99.5 and ``threshold_long`` (seed 40) 76.9 against
92.3, which is the spread of the load.

The coverage build (``--coverage-line --coverage-user`` with
``dv/coverage/hardened_cell_off.vlt``) writes 91 MB of C++ in 88 files at the
default parameters, about as much as the test build. Most of it sits in
eight files of fast code of 8 to 14 MB and four of slow code of 4 to 16 MB,
which hold the flattened block and bank. The test classes are one file of
1 MB, but their tasks become C++ coroutines, and clang++ spends minutes on
that file alone. The coverage build with ``zero_sum`` (seed 3) after it took
12.3 CPU-minutes (739 s, 2 compile jobs, 10 minutes of wall time at a load of
20 to 25), less than the 19 CPU-minutes once measured at a load of 25 to 40.

We did not cut the C++ at its cause in this round. That would mean keeping
the bank's cells from being written out one by one, and the trials above
show that ``no_inline`` alone does not do it. A lower optimization does not
pay off over the list either. -O0 saves about a third of the compile, some
4 CPU-minutes, but each short case then runs about ten times as long, about
6 CPU-minutes instead of 40 CPU-seconds. Instead CI builds the testbench
once, at the defaults, and the four cases at the small and large sets run in
the team's simulator (see "Where the tests run").

No assertion of ``dv/checkers`` uses the sequence operators ``or``,
``within`` or ``[->N]``, which Verilator 5.052 accepts without checking them.
The 201 assertion and cover statements and 17 named properties use ``|->``,
``|=>``, ``##N``, ``[*N]``, ``disable iff``, ``$past``, ``$stable``,
``$rose`` and ``$changed``. ``dv/run_planted_bug.py`` runs a planted bug in
Verilator with ``--sim verilator`` and ``--stim-sim-cmd``. In Verilator at
-O0, ``token_before_lock`` made ``a_start_phase``, the assertion its table
names, fire in cycle 20 of ``zero_sum``, and ``commit_stays_armed`` made
``fire_disarms`` fire in cycle 125,996, so ``dv/run_planted_bug.py`` passed
both. ``relock_after_two_slots`` was not run in Verilator.

The configuration unit's own testbench (``make vunit-tb_mt_cfg_rad``) is
left out of ``make test`` and ``make coverage``, and so is
``tb_mt_cfg_rad_modes``. Its testbench compares every
active group, and part of the shadow, with its own model in every cycle, and
Verilator turns that testbench into very large code. It built and passed
before, in 15 to 30 minutes of clang++. On this RTL Verilator itself no longer
gets through it: with ``dv/verilator.vlt`` it was stopped after 19 minutes of
wall time at a load of about 50, with the model functions also public (so
that they are called instead of inlined) after 8 minutes, and without the
file after 10 minutes at a load of about 12. The coverage build of
``tb_mt_cfg_rad_modes``, which wraps the same testbench, spent 24 minutes of
wall time in Verilator and wrote 299 MB of C++. The testbench's model
functions have not been rewritten yet (Verilator 5.052 refuses ``no_inline``
on functions), and neither testbench was tried again
in this round. ``commit_live`` runs the configuration unit in Verilator
through the I2C port.

Gate-level checks
-----------------

The netlist of ``make synth`` runs the same top-level flow as the RTL. Pass A
and the reference model are unchanged, and pass B builds the testbench around
the netlist instead of ``rtl/``. Both targets run outside continuous
integration, because they need a netlist from ``make synth`` first and take
minutes each.

=============================== =============================================
Target                          Run
=============================== =============================================
``make gate-test``              one top-level test from random flop values,
                                every frame and I2C read checked against the
                                model
``make gate-xstart``            the same test from X in every flop and RAM
                                row, with the unknown-value check below
``make gate-xstart-planted``    a copy of the netlist with one output flop
                                that never leaves X, which the check must
                                catch
=============================== =============================================

The netlist is simulated with the kit's behavioural models of the RVT cells,
with their specify blocks off, so every cell has zero delay and no timing
check runs. The register-file macro runs on the same testbench model that
``tb_mt_ram_1r1w`` uses, which returns X for a read of the row being written
and while the read is off. In the build folder the netlist's top is renamed,
and ``dv/tb/gate/mt_conc_gate.sv`` stands in for ``mt_conc`` with its three
parameters, so ``mt_conc_tb`` compiles unchanged. Synthesis builds only the
default parameters, and the wrapper stops with an error for any others.

The unit checkers are not compiled in these runs
(``dv/tb/gate/mt_conc_gate_tb.f``), because they bind to RTL modules and name
signals that synthesis has flattened or renamed. The port checker is
instantiated on the ports and stays. The netlist is therefore checked by the
scoreboard and the port assertions alone.

Every top-level test starts with about 125,000 cycles of I2C configuration,
so what a test reaches matters more than its length. We run ``crc_modes``
with seed 184 (``GATE_TEST``, ``GATE_SEED``). It commits each of the eight
modes twice in random order, each time with a random table that has the
frame CRC field on, and feeds showers, random, pedestal, maximum and zero
cells. The encoder in both topologies, the three selection units, the
payload buffer with its RAM macro and the packer's CRC stage therefore all
fill frames that the scoreboard compares word for word, and the back-end
monitor checks the CRC of every data frame. An encoder test would leave the
payload buffer empty. Up to version 1.2 the gate-level runs took
``mode_changes`` (seed 33), which draws the CRC field only half the time.

Since version 1.4 the default is ``report_modes`` (seed 192), which commits
every mode once with the frame CRC and the upset report on. Neither test
touches the pattern generator or the snapshot buffer, so for version 1.5 we
also run ``pattern_self_test`` (seed 308), with ``GATE_TEST`` and
``GATE_SEED`` on the command line. It writes all 16 entries of every link
into the pattern memory and reads them back, hands every link to the
generator through two commits, arms the snapshot on the output frames with a
manual trigger, reads the 16 captured entries back, and hands the links back
with a third commit. The one-port RAMs of both units therefore run on their
macro models, and every word they return reaches the scoreboard through a
frame or an I2C read. The test is long for its content (941,327 cycles),
because most of it is I2C traffic.

``make gate-test`` starts every flop of the netlist at a seeded random value,
as the RTL runs start the block. The RTL runs use the simulator's two-state
mode for this, which ran the netlist far too slowly, so the netlist run draws
the flops' start values and stays in four states. RAM rows start at X.

Unknown values after reset
~~~~~~~~~~~~~~~~~~~~~~~~~~

The specification (Reset) says every output is known from the second rising
edge of clk after rst_n falls, and that i2c_sda_oe goes low as soon as rst_n
falls. ``make gate-xstart`` runs the test from X, with
``mt_conc_x_checker`` bound to the wrapper (``dv/tb/gate/mt_conc_xstart_tb.f``).
It samples the outputs at every falling edge of clk and fails the run when

* i2c_sda_oe is not 0 while rst_n is low, from the first falling edge on,
  which comes before any rising edge;
* m_link_strobe, i2c_sda_oe or any bit of m_link_data is X or Z from the
  second rising edge after rst_n falls to the end of the run, in reset and
  after it.

The first unknown of each signal, and of each output link's word, is reported
with its cycle. At the end the checker prints every unknown signal with its
first and last cycle, the number of cycles and the bits, which is what is needed
to trace it. It also fails if it saw no frame. Note that the
scoreboard copies each frame into two-state bits, where an X reads as 0. Out
of reset the port checker already asserts known outputs (m_link_data from the
first frame on), so this checker adds the cycles in reset, the words before
the first frame and a report by cycle and bit.

``make gate-xstart-planted`` shows that the check can fail. In a copy of the
netlist, the output flop behind bit 0 of link 0 takes its own output as its
next value, so it never leaves X. The target passes only if ``zero_sum``
(seed 3) then fails with the checker naming link 0.

Results
~~~~~~~

Measured with ``pattern_self_test`` seed 308 on the netlist of ``make
synth`` on commit 874b852 (version 1.5 with the pattern generator as changed
in commit a297184, 340,629 cells), one run at a time, on a machine at a load
average of 18 to 45. The times include pass A, the model and the simulator's
build of the netlist.

================================ ============================================ ==========
Target                           Result                                       Time
================================ ============================================ ==========
``make gate-test``               pass: 72,402 frames, 75,229 records and      13 min 50 s
                                 1,634 I2C reads equal to the model (the
                                 pattern entries of all 12 links, the 16
                                 snapshot entries and the status registers
                                 among them), and 62,463 data frames with the
                                 CRC field on checked by the back-end monitor
``make gate-xstart``             pass: the same frames, records and reads,    12 min 24 s
                                 and every output known in all 941,326
                                 cycles from the second edge after rst_n fell
``make gate-xstart-planted``     pass: ``zero_sum`` (seed 3) fails with bit 0  1 min 48 s
                                 of link 0 unknown in all 143,577 cycles from
                                 cycle 2 on
================================ ============================================ ==========

The same ``make gate-test`` also passed, with the
same counts, on the netlist of commit 55efdcb, whose RTL differs only in the
pattern generator's loads of staged entry B, in 35 min 29 s at a load
average of 35 to 49.

The default test ran on the same netlist of commit 874b852 as well, at a load
average of about 19 to 35:

================================ ============================================ ==========
Target                           Result                                       Time
================================ ============================================ ==========
``make gate-test``               pass: 31,449 frames, 32,489 records and 69   4 min 7 s
                                 I2C reads equal to the model, every mode
                                 committed once (1,101 record frames in
                                 mode 6, 857 in mode 7), and 21,576 data
                                 frames with the CRC field on checked by the
                                 back-end monitor (13,335 in a low and 8,241
                                 in a high half word)
``make gate-xstart``             pass: the same frames, records and reads,    4 min 22 s
                                 and every output known in all 408,937
                                 cycles from the second edge after rst_n fell
================================ ============================================ ==========

Measured on the netlist of ``make synth`` on commit 3d6ad68 (version 1.3,
325,806 cells) with ``crc_modes`` seed 184, on a machine at a load average of
15 to 18. The times include pass A, the model and the simulator's build of
the netlist.

================================ ============================================ ==========
Target                           Result                                       Time
================================ ============================================ ==========
``make gate-test``               pass: 54,481 frames, 56,249 records and 111  5 min 29 s
                                 I2C reads equal to the model, all eight
                                 modes committed twice (11,024 frames in
                                 mode 0, 3,677 in 1, 3,658 in 2, 3,561 in 3,
                                 8,111 in 4, 3,629 in 5, 2,286 in 6 with 855
                                 records, 7,974 in 7 with 4,105 records), and
                                 44,677 data frames with the CRC field on
                                 checked by the back-end monitor (14,833 in a
                                 low and 29,844 in a high half word)
``make gate-xstart``             pass: the same frames, records and reads,    4 min 30 s
                                 and every output known in all 708,345
                                 cycles from the second edge after rst_n fell
================================ ============================================ ==========

The 9,804 frames with the field off leave under the reset table, before the
commit of the bring-up. ``make gate-xstart-planted`` passed on the same
netlist in 67 s: ``zero_sum`` (seed 3) failed with bit 0 of link 0 unknown
in all 141,796 cycles from cycle 2 on.

On the netlist of release 1.0 (last changed in commit de0319b, 317,651
cells) the same targets ran ``mode_changes`` seed 33. The times are
wall-clock on a shared machine that CI and layouts kept busy, and include
pass A, the model and the simulator's build of the netlist. The same runs
passed on the netlists of commits 3e321c8, 784e390 and ea2a1e7 before it, in
about 2 min 35 s each on a quieter machine.

================================ ============================================ ==========
Target                           Result                                       Time
================================ ============================================ ==========
``make gate-test``               pass: 25,907 frames and 60 I2C reads equal   6 min 20 s
                                 to the model, every mode committed
                                 (encoder 4,806 frames after bring-up,
                                 threshold-sum 3,192, best-choice 1,750,
                                 super-trigger-cell 2,317, repeater 3,479)
``make gate-xstart``             pass: the same frames and reads, and every   8 min 50 s
                                 output known in all 336,890 cycles from the
                                 second edge after rst_n fell
``make gate-xstart-planted``     pass: ``zero_sum`` (seed 3) fails with bit 0  not timed
                                 of link 0 unknown from cycle 2 to the end
================================ ============================================ ==========

Two longer tests were also run once, with ``GATE_TEST`` and ``GATE_SEED``
set on the command line, on the netlist of an earlier RTL (309,431 cells).
They have not been run again on the present one.

==================== ================== ==== =================================== ==========
Target               Test               Seed Result                              Time
==================== ================== ==== =================================== ==========
``make gate-test``   ``encoder_long``   1    pass: 30,641 frames, 20,000 of them 6 min 4 s
                                             at a latency of exactly 64
``make gate-xstart`` ``threshold_long`` 40   pass: 29,075 frames, every output   6 min 12 s
                                             known in 378,082 cycles
==================== ================== ==== =================================== ==========

No X survived reset, so there is no finding to pass on. Note that this does
not cover the other parameter sets, whose netlists are not built, nor any
timing, because the cells have zero delay.

Continuous integration
----------------------

``.ci/run`` installs what the checks need (Debian packages, then the Python
packages of the model and the encoder checks), stops at once if a tool is
missing, and runs six make targets: ``lint``, ``test``, ``elab``,
``coverage``, ``formal`` and ``mutants``. ``make lint`` and ``make formal``
run in the background beside the others, because much of their time is
single-threaded. ``make coverage`` follows ``make test`` and only merges and
reports the data that ``make test`` collected. Each target's log is kept in
``build/ci/<target>.log``. The run prints one verdict line per target with its
wall time and CPU time, then the wall time and CPU time (user and system, of
every process of the run) of the whole run, and it ends with the line ``N
passed, N failed`` over the six targets. Any failing target fails the run.

CI must finish within 90 minutes of wall time on two cores. We measure that
with ``.ci/run`` on a clean clone, with an empty HOME, under ``taskset -c
0,1`` (so ``nproc`` reports 2) and with nothing else running. That leaves
room for about 150 CPU-minutes, since two cores are never both busy for the
whole run. The jobs of each step follow from the number of cores n that
``nproc`` reports:

================= ==================================================== ============
Step              Jobs                                                 Runs beside
================= ==================================================== ============
``make lint``     6 (one per tool and parameter set)                   the others
``make formal``   3 proofs at a time, 1 below 6 cores                  the others
``make test``     3n/4 top-level cases at a time (at least 2), and     lint, formal
                  n/2 make jobs (at least 2) for the rest, 4 compile
                  jobs per Verilator build (2 below 4 cores)
``make coverage`` merge and report only                                lint, formal
``make elab``     1                                                    lint, formal
``make mutants``  n/2 rows at a time (at least 2)                      lint, formal
================= ==================================================== ============

On two cores this gives two top-level cases, two make jobs and two compile
jobs, and two mutant rows at the end, so both cores stay busy up to the last
step. Below four cores every simulator run takes one thread
(``SIM_THREADS=1``, two otherwise). On an idle machine the checking pass of
``mode_crosses`` (seed 62) took 140 s and 434 CPU-seconds with two threads,
and 150 s and 315 CPU-seconds with one, and on two busy cores only the CPU
time counts. Every step except ``make formal`` runs at nice 10. A proof's limit
(1,200 s) is wall time, and without the lower priority the tests beside it
would take most of its core. None of these job counts comes near the 24 GiB
of the machine: a Verilator compile job or a simulator run takes 1 to 2 GB.

Where the tests run
~~~~~~~~~~~~~~~~~~~

Every test of ``make test`` runs once. The top-level cases at the defaults
and most testbenches run in Verilator with coverage on, so the same run both
checks and measures.

=============================================== ========================================= ==========================
Tests                                           Where                                     Builds
=============================================== ========================================= ==========================
top-level cases at the defaults                 stimulus pass in the team's simulator,    one Verilator build of the
                                                checking pass in Verilator with line,     testbench with the block
                                                branch and user coverage
top-level cases at the small and large sets     both passes in the team's simulator       compiled with each run
19 unit, block and aligner testbenches          Verilator with line and branch coverage,  one build each
                                                and user coverage in the conv and dense
                                                testbenches
``tb_mt_cfg_rad`` and ``tb_mt_cfg_rad_modes``   the team's simulator                      compiled with each run
``tb_mt_link_aligner`` once more                the team's simulator                      compiled with each run
the deliberate test bugs                        the team's simulator                      compiled with each run
reference model, encoder checks,                Python                                    none
register header
=============================================== ========================================= ==========================

``tb_mt_cfg_rad_modes`` builds the configuration unit's testbench with
MT_MODES_PROVIDED set to 0x3F, which closes the automatic modes. The release
provides every mode, so this build is the only one in which CHECK_STATUS bit 0
is set and the mode mask refuses a commit. Its other cases repeat those of
``tb_mt_cfg_rad`` with modes 6 and 7 refused.

Every checker that is bound into the block checks in Verilator as well, since
none of them uses a sequence operator that Verilator 5.052 leaves unchecked
(``or``, ``within`` or ``[->N]``). Two things differ from a run in the team's
simulator. The antecedent covers of ``dv/checkers/mt_antecedent.svh`` are
left out of Verilator builds, so ``make antecedents`` has no counts from a
make test run other than the runs in the team's simulator. And
``tb_mt_link_aligner`` skips, in Verilator, its case of a flipped copy of the
lock state and of the run counter, whose writes into the register copies made
the build very slow, so ``make test`` also runs that testbench in the team's
simulator, as ``tb_mt_link_aligner_sim``.

Every case of the list runs at the defaults or at one of the lint sets, small
(MAX_LINKS 4, ACC_W 14, BUF_DEPTH 4) or large (MAX_LINKS 14, ACC_W 24,
BUF_DEPTH 16), and ``dv/run_top_test.py`` refuses a case at any other set.
CI keeps one case at each of the small and large sets, both of
``repeater``: at the large set (seed 30) it commits a repeater table, and at
the small set (seed 31) it checks that the repeater mode is refused. A
Verilator build with coverage costs about as much as five cases in the
team's simulator, so these two run there, both passes, and leave no coverage
data. The coverage figures therefore come from the cases at the defaults and
the testbenches. ``make coverage`` on the data of 66 cases at the defaults
and the 19 testbenches gave 410 of 410 lines, 342 of 343 branches and 100 of
100 cover points, the figures of "Coverage" before the move.

``make regress`` runs what left CI, outside it and before every sign-off:

================================================ =============================================
Runs                                             Where
================================================ =============================================
23 top-level cases at the small and large sets    Verilator without coverage, one build per set
(dv/tests/cases/regress_tests.txt), each a test
that CI runs at the defaults
``repeater`` (seed 32) at MAX_LINKS 11, the       Verilator without coverage, a build of its own
smallest build whose links hold a repeater
frame, so with no spare link
eleven 20,000-crossing runs at the defaults,     Verilator without coverage, a build of its own
whose modes ``make test`` runs in shorter cases
(see below)
the soak cases of ``soak_tests.txt``, every       both passes in the team's simulator
seed beyond seed 1
the voter check (``voter_readers``) at the small  the same script as ``make formal``
and large sets
================================================ =============================================

Each end of every parameter range is still run by every test that ran it,
now in ``make regress``: ``params``, ``threshold_long``,
``threshold_poisson``, ``threshold_train_commits`` and ``threshold_full`` at
the small set, ``repeater_long``, ``mode_changes``, ``params`` and the two long
threshold-sum tests at the large set, and ``best_choice_long``,
``max_code_modes``, ``check_ranges`` and ``record_length_upset`` at the small
set. ``threshold_mode_switch`` and ``threshold_shrink_p`` run at both sets
with the same seed. ``make regress`` writes one line per run, the commit it
ran on and the count to ``build/regress/summary.txt``, and fails if any run
fails. It has not run on the RTL of version 1.3, because the sign-off runs
of synthesis, layout, the netlist and the upset campaign took the time.

No case left ``make test`` when the run was cut down for version 1.4 (see
"Budget"). Every test at the defaults appears once in ``top_tests.txt``, so
none of them repeats another at a second seed or length. The only repeats
are the nine cases at the small and large sets, and the measured results
cite them as the evidence of ``make test`` for the parameter range, the CRC
at 14 links, the self-check and the upset report at 4 links, so they stay.
The 20,000-crossing runs of every mode stayed in CI as well for version 1.4.

For version 1.5 the eleven 20,000-crossing runs moved to ``make regress``,
at their own seeds and at the defaults, because each repeats at length a mode
that shorter cases of ``make test`` already check frame by frame (see
"Budget" for what they cost):

=========================== ==== ==================================================
Run                         Seed Shorter cases of the same mode in ``make test``
=========================== ==== ==================================================
``encoder_long``            1    ``max_code``, ``zero_sum``, ``link_loss`` and the
                                 other mode 0 cases
``best_choice_long``        27   ``bc_n_out_links``, ``max_code_modes`` and the mode
                                 walks
``stc_long``                28   ``max_code_modes`` and the mode walks
``repeater_long``           29   ``repeater`` (seed 32)
``threshold_long``          40   ``threshold_poisson``, ``threshold_full`` and the
                                 other threshold-sum cases
``encoder_b_long``          81   the other ``encoder_b_`` cases
``auto_long``               161  ``auto_boundary``, ``auto_commits`` and the other
                                 mode 6 cases
``auto_b_long``             162  ``auto_link_loss``, ``auto_out_link_reset`` and
                                 the other mode 7 cases
``crc_long``                189  the other ``crc_`` cases
``pattern_long_encoder``    309  ``pattern_lengths`` to ``pattern_self_test``
``pattern_long_threshold``  310  the same
=========================== ==== ==================================================

``best_choice_long`` and ``stc_long`` also run a quarter of their crossings
with every gain equal, which puts ties into the best-choice and
super-trigger-cell orders in every crossing. In ``make test`` those ties are
checked by ``tb_mt_best_choice``, which holds the super-trigger-cell repeater
as well: all cells equal, 18 equal cells across the rank 16 boundary, and two
cells of one group tied. At the top level they are now checked before every
sign-off only.

The upset campaign's ``upset_pattern`` (seed 311), also 20,000 crossings,
was added to ``make regress`` alone, beside the campaign that runs it, for
the same reason: the pattern and snapshot cases of ``make test`` check the
same units frame by frame.

Every top-level case still checks the latency of every frame, so moving the
long runs takes away length, not a rule. ``make coverage`` reports on the
cases that stay, and it must meet its targets with them alone. That has not
been shown yet: neither ``make test`` nor ``make regress`` ran to the end on
the shorter lists, because the shared machine was loaded to 35 to 55 at the
time (see "Budget").

The stimulus pass stays in the team's simulator, where it costs 1 to 7
CPU-seconds a case, about 5 CPU-minutes for the list. In Verilator it
would need a build of its own for each set, without the block, and that
build does not get through Verilator today: the cover points' ``bind mt_conc``
reaches into the block's units (``u_time_base.strobe_missing`` and others),
and without the RTL there is no ``mt_conc`` to bind into. The team's
simulator leaves such a bind out. A stimulus drawn in Verilator can also
differ from the simulator's for the same seed, so a move would mean showing
again that every case reaches what it aims at.

Bring-up
~~~~~~~~

A top-level case starts by writing the configuration over I2C at the
target's minimum timing, about 290 cycles a byte. The whole configuration is
372 bytes (settings and field table, gains, convolution and dense weights
with their shifts and scales, and four thresholds), which takes about
125,000 cycles, most of a short case. ``make test`` and ``make regress``
run the cases with ``+lean_bring_up`` (``--lean-bring-up`` of
``dv/run_top_test.py``), and then a case that never runs the encoder leaves
the convolution and dense weights, shifts and scales at reset. These are the
threshold-sum cases, except ``threshold_train_commits``, which commits the
encoder later, and the 20,000-crossing runs of best-choice,
super-trigger-cell and repeater. Gains and thresholds are written as before,
because every mode reads the gains and the threshold-sum selector reads the
thresholds.

Such a case still draws every value it drew before, the junk bits of the
blocks it leaves out included, so the rest of its stimulus is the same. The
testbench's copy of the shadow holds the reset values, and the model sees no
write, so a read of those registers is checked against reset. Every encoder
case, every I2C and commit case and the soak tests write the whole
configuration. Without the option every case writes all of it, which the
upset campaigns rely on, because their injection cycles (the fixed finding in
``threshold_long`` among them) count from the start of the run.

=========================== =========================== ===========================
Case                        Whole configuration         ``+lean_bring_up``
=========================== =========================== ===========================
``threshold_full`` seed 63  308 bytes, 131,045 cycles   236 bytes, 109,400 cycles
``stc_long`` seed 28        684 bytes, 515,942 cycles   452 bytes, 447,302 cycles
=========================== =========================== ===========================

The bytes are those of every I2C write of the run, and the cycles those of
the whole run.

Budget
~~~~~~

CPU time is user plus system time of every process, taken with
``/usr/bin/time -v`` on the shared 8-core machine, where seven other jobs kept
the load at 12 to 25. Wall times under that load mean little, CPU times are
fairly honest.

A clean-clone run of ``.ci/run`` on commit 73205dd, on an idle 8-core machine
with an empty HOME, passed all six targets in 34 min 41 s and 218
CPU-minutes: ``make test`` 1,689 s and 162 CPU-minutes, ``make mutants`` 28,
``make formal`` 19 and ``make lint`` 7 CPU-minutes. On two cores that is
about 110 to 125 minutes. Three coverage builds of the top-level testbench
and 91 cases made up most of ``make test``, and every case first spent about
125,000 cycles configuring the block over I2C.

The parts of the present list, measured one by one:

================================= ========================================== ===================
Part                              Measured                                   CPU
================================= ========================================== ===================
Verilator build of the top-level  defaults, with ``zero_sum`` (seed 3) after 12.3 CPU-min
testbench with coverage           it, 2 compile jobs
the top-level list after that     66 cases at the defaults and 4 in the      76.5 CPU-min
build                             team's simulator, 2 at a time
a case at the small or large set  ``params`` seed 20 (small), both passes    2.3 CPU-min
in the team's simulator
stimulus pass, team's simulator   ``threshold_full`` (seed 63)               1.5 CPU-s
checking pass in Verilator        ``zero_sum`` (seed 3)                      31 CPU-s
\                                 ``threshold_poisson`` (seed 43)            77 CPU-s
\                                 ``stc_long`` (seed 28)                     111 CPU-s
testbenches, deliberate bugs,     every target of ``make test`` but the      35.7 CPU-min
model, encoder and header checks  top-level list, one job at a time
``make formal``                   18 proofs and checks, ``FORMAL_JOBS=1``    17.8 CPU-min
                                  under ``taskset -c 0,1``, 22 min 10 s of
                                  wall time
================================= ========================================== ===================

The longest proof took 246 s (``payload_buffer``), a fifth of its limit,
and ``make formal`` used 80% of one core over its wall time. It fits beside
the tests, because on two cores it gets most of one core at its higher
priority and ends well before ``make test``.

The list now holds 66 cases at the defaults and two in the team's simulator,
so ``make test`` comes to about 12 + 67 + 5 + 36 = 120 CPU-minutes. With
lint and mutants as in the run of commit 73205dd, the whole run on two cores
should take:

================= ============ ============================================
Step              CPU-minutes  From
================= ============ ============================================
``make test``     120          the parts above
``make coverage`` 1            merge and report
``make elab``     0            synthesis lint
``make mutants``  28           run of commit 73205dd
``make lint``     7            run of commit 73205dd
``make formal``   18           the run above
whole run         174          about 87 minutes on two busy cores
================= ============ ============================================

This misses the aim of 150 CPU-minutes, and the cases still to come (about
ten short top-level cases of about a CPU-minute each with their stimulus
pass and model, and one more 20,000-crossing run of about 2 CPU-minutes)
bring it to about 186, some 93 minutes on two cores. Most of what is left is
bring-up: every encoder case writes all 372 bytes of the configuration,
about 27 of the 31 CPU-seconds of ``zero_sum``, and the encoder reads every
one of them. The other large parts are the one coverage build (12
CPU-minutes), the testbenches and deliberate bugs (36) and the mutants (28).

The measurement of the whole run was taken once, on commit b5cdf5a (the
present tests with the 14 cases of topology B and ``record_count_map_flag``),
from a clean clone with an empty HOME under ``taskset -c 0,1`` (``nproc``
reports 2), with nothing else running on the machine. It was stopped inside
``make mutants`` after 94 minutes, when the working window closed:

================= ============ =========== =======================================
Step              Wall         CPU-minutes Result
================= ============ =========== =======================================
``make lint``     838 s        7           pass, beside the others
``make formal``   1,439 s      19          19 of 19, beside the others
``make test``     5,014 s      140         114 of 114 passed, and
                                           ``encoder_accuracy_b`` failed as a
                                           listed known failure
``make coverage`` 5 s          0           pass: 435 of 435 lines, 352 of 353
                                           branches, 105 of 105 cover points
``make elab``     2 s          0           pass
``make mutants``  stopped                  not finished
================= ============ =========== =======================================

The coverage build of the top-level testbench took 30 minutes of wall time
(minutes 1 to 31 of the run) with two compile jobs beside lint, the proofs
and the testbench builds, and the list then ran at about 1.4 cases a minute.
``make test`` ended at minute 84. The mutants (28 CPU-minutes in the run of
commit 73205dd, two rows at a time) start only after it, so the run would end
at about 100 minutes. That misses the budget of 90 minutes, though it stays
inside the two-hour limit.

Four changes followed, none of which drops or shortens a test. The
testbenches' coverage builds compile at -O0, because their runs take seconds
and their builds minutes. The top-level build groups its small C++ files
into eight compiles ("Verilator builds"). ``make mutants`` takes the
verdicts of make test's own simulator runs when the files and the command
are the same, runs one queue with the longest first, and stops a mutated
copy's simulation at its first error ("Mutants"). Below four cores every
simulator run takes one thread ("Continuous integration").

The second measurement, on commit 0152c0b, was taken the same way (a clean
clone with an empty HOME under ``taskset -c 0,1``, with nothing else
running). It passed 6 of 6 in 66 min 21 s of wall time and 132 CPU-minutes,
inside the budget:

================= ============ =========== =======================================
Step              Wall         CPU-minutes Result
================= ============ =========== =======================================
``make lint``     739 s        6           pass, beside the others
``make formal``   1,355 s      17          19 of 19, beside the others
``make test``     3,714 s      99          114 of 114 passed, and
                                           ``encoder_accuracy_b`` failed as a
                                           listed known failure
``make coverage`` 4 s          0           pass: 435 of 435 lines, 352 of 353
                                           branches, 111 of 111 cover points
                                           and 22 of 22 checker cover points
``make elab``     1 s          0           pass
``make mutants``  262 s        8           35 of 36 killed, M01 proved
                                           equivalent
================= ============ =========== =======================================

The top-level coverage build still took 25 minutes of wall time beside lint,
the proofs and the testbench builds, and ``make test`` ended at minute 62.

The third measurement, on commit 266b9d0 with the automatic modes (17 more
top-level cases, two more deliberate bugs, two more proofs and five more
mutant rows), was taken the same way. It passed 6 of 6 in 55 min 44 s of
wall time and 111 CPU-minutes:

================= ============ =========== =======================================
Step              Wall         CPU-minutes Result
================= ============ =========== =======================================
``make lint``     540 s        4           pass, beside the others
``make formal``   1,707 s      25          21 of 21, beside the others
``make test``     3,199 s      76          132 passed, and ``encoder_accuracy_b``
                                           and ``top_auto_upset_map_134`` failed
                                           as listed known failures
``make coverage`` 3 s          0           pass: 448 of 448 lines, 358 of 359
                                           branches, 148 of 148 cover points
                                           and 22 of 22 checker cover points
``make elab``     0 s          0           pass
``make mutants``  142 s        5           40 of 41 killed, M01 proved
                                           equivalent
================= ============ =========== =======================================

The CPU time of each step is that of make and what it waited for, as
``.ci/run`` takes it, and the run's own total includes the package checks.
The test step took less wall and CPU time than in the run of commit 0152c0b
although it holds more cases. The two runs are one sample each and were
not repeated, so the difference says little beyond the budget being met.

On the RTL of version 1.4, with 117 top-level cases at the defaults, nine
at the small and large sets and ten deliberate bugs, the clean-clone run on
two cores (``taskset -c 0,1``, empty HOME, idle machine) passed 6 of 6 but
took 93 min 6 s of wall time and 185 CPU-minutes: ``make test`` 5,252 s and
142 CPU-minutes, ``make formal`` 1,988 s and 29 CPU-minutes beside it,
``make mutants`` 321 s and ``make lint`` 435 s. The first two top-level
cases waited about 19 minutes for the coverage build, and the
20,000-crossing cases took 100 to 165 s each. The aim is now at most 150
CPU-minutes, so that the next version, with about 25 more top-level cases
(some 15 CPU-minutes), still fits 90 minutes on two cores.

The parts were measured again one by one. These figures come from the shared
8-core machine at a load of 10 to 30, where a process shares its core with
others, so they are higher than on an idle machine and only their
differences count. Wall times under that load are not given.

========================================== ================================= ==============
Part                                       Measured                          CPU
========================================== ================================= ==============
coverage build of the top-level testbench  at -O1, ``zero_sum`` (seed 3)     777 CPU-s
with ``zero_sum`` after it                 after it
\                                          at -O2, the same                  1,065 CPU-s
``zero_sum`` (seed 3), whole case          -O1 build, -O2 build              71, 50 CPU-s
``threshold_long`` (seed 40), whole case   -O1 build, -O2 build              191, 161 CPU-s
stimulus pass, team's simulator            ``zero_sum``, ``threshold_long``  3.4, 5.0 CPU-s
reference model                            ``zero_sum``, ``threshold_long``  4.2, 10.3 CPU-s
the ten deliberate bugs                    ``make -j1 test-planted``,        28.9 CPU-min
                                           ``SIM_THREADS=1``
Verilator lint at the defaults             ``make lint-verilator-defaults``  102 CPU-s
slang lint at the defaults                 ``make lint-slang-defaults``      1.8 CPU-s
encoder checks                             ``make test-encoder``             17.8 CPU-s
========================================== ================================= ==============

The one change taken is the coverage build at -O2 (``VERILATOR_COVERAGE_OPT``,
"Verilator builds"). It costs about 5 CPU-minutes more compile and saves
about a third of the checking pass of a short case and a sixth of a
20,000-crossing one, in every one of the 117 cases at the defaults.

These were tried and not taken:

- Ending a deliberate bug's run at its first error (the simulator's
  first-error option and ``+stop_at_first_error``). The ten took 19.4
  instead of 28.9 CPU-minutes, but only ``token_before_lock`` and
  ``commit_stays_armed`` still passed. In the other eight the check that the
  bug's row names is not the first error. A checker assertion or a frame
  mismatch comes first, such as the frame word of ``report_training`` at
  cycle 210,478 before its upset report check, so the run would no longer show
  that the named check catches the bug.
- Verilator lint with ``-fno-dfg`` (37 instead of 102 CPU-s) or with
  ``-fno-dfg -fno-gate`` (45 CPU-s). Both gave 19 UNOPTFLAT warnings on
  loops that those optimizations resolve, so lint keeps Verilator's
  defaults. Most of the lint time is those two optimizations (58 s and 49 s
  of 192 s in ``--stats``). If the other two sets cost as much as the
  defaults, the six lint runs take about 5.2 CPU-minutes. Fewer at once
  would change their wall time, not their CPU time, so ``make lint`` still
  runs all six together.
- The simulator's compile cache for the stimulus pass. A second stimulus
  pass from the same cache took 1.5 to 3.9 instead of 3.4 to 5.0 CPU-s,
  about 3 CPU-minutes over the list. It was not added in this round.
- Moving cases to ``make regress``. No case at the defaults repeats another
  (see "Where the tests run").

``make test`` with ``JOBS=2 TOP_JOBS=2 VERILATOR_JOBS=2 SIM_THREADS=1`` was
started on the changed tree at a load of 10 to 30. It had not finished
when this was written. It had used 106 CPU-minutes for the Python checks,
the testbenches, the deliberate bugs, the coverage build and 23 of the 126
top-level cases, all of which passed but for the listed known failure
``encoder_accuracy_b`` and the two encoder checks that need onnx, which
this machine lacked (``make test-encoder`` passed them on its own after the
install). At that load a case took more CPU time than in the earlier
measurements (``zero_sum``, seed 3, 71 CPU-s at -O1 against 31 in the table
of parts above), so the partial figure cannot be set against the idle run,
and the whole figure of ``make test`` with the -O2 build is not measured. From the parts
above, scaled to the idle run, the build adds about 4.5 CPU-minutes, and the
checking passes save about 18 CPU-minutes over the 108 shorter cases and
about 3 over the nine 20,000-crossing cases. That gives about 125
CPU-minutes for ``make test`` and about 168 for the whole run, with
``make formal`` at its 29 CPU-minutes. This is an estimate, and it still
misses the aim of 150 CPU-minutes by about 18. The largest part left in
``make test`` is the ten deliberate bugs (28.9 CPU-minutes above). A run
that stopped once the named check had fired, rather than at the first error,
would save at best about a third of that. The first errors of the ten come
between cycle 9 of 143,860 (``token_before_lock``) and cycle 210,478 of
222,881 (``report_lost_in_training``), and the named check never comes
before the first error.

The runner now ends a deliberate bug's checking pass once its named check
has fired ("Deliberate test bugs"). On the eleven rows,
``make -j2 test-planted JOBS=2 SIM_THREADS=1`` took 24.2 CPU-minutes
(1,375 s user and 75 s system) on the shared machine at a load of 1 to 10,
and caught 10 of the 11 bugs. The earlier runner, from the same commit and
with the same commands two at a time, took 30.1 CPU-minutes (1,719 s user
and 88 s system) on the eleven rows and caught the same 10, but the load
rose from 8 to 61 during that run. Because a loaded machine inflates CPU
time, the saving of about 6 CPU-minutes is only a rough figure. The 28.9
CPU-minutes above were taken on ten rows at a load of 10 to 30.
The stimulus pass and the model still run for every row. Leaving out the
model where the named check is a bound assertion was not tried.

``record_count_unchecked`` is not caught. ``record_length_upset`` (seed 78)
passes with the bug in place, so its checking pass runs to the end. With
the earlier runner, on the same RTL, the row fails in the same way, so the
change of runner is not the cause.

For version 1.5 the runner prints the CPU time of every top-level case by
step in ``build/top.log`` (build, stimulus pass, model and checking pass, for
example ``CPU 2 s stimulus, 3 s model, 35 s check``), and ``make test``
writes that of every other test it records to ``build/cpu_times.txt`` (user,
then system). We measured the parts of version 1.5 with these on the shared
machine, at a load average of 25 to 55, with ``JOBS=2 TOP_JOBS=2
VERILATOR_JOBS=2 SIM_THREADS=1``. The top-level cases ran on the coverage
build at -O2, as ``make test`` runs them:

=============================================== ================================== ============
Part                                            Measured                           CPU-s
=============================================== ================================== ============
coverage build of the top-level testbench       -O2, two compile jobs              1,019
the eleven 20,000-crossing runs                 whole case (stimulus, model,       1,547 (95 to
                                                checking pass)                     245 each)
the first eight short cases of the list         ``max_code`` to ``cancel``, whole  40 to 87,
                                                case                               57 on average
the generator and snapshot cases                seeds 301 to 308, whole case       108 to 359,
                                                                                   1,551 in all
``repeater`` at the large and small sets        both passes in the team's          149, 163
                                                simulator
``tb_mt_cfg_rad``, ``tb_mt_cfg_rad_modes``      team's simulator                   176, 158
``tb_mt_pattern_gen``, ``tb_mt_snapshot``,      coverage build and run             114, 366, 4
``tb_mt_ram_1rw``
deliberate test bugs                            12 of the 14 rows, one at a time   1,437 (12 to
                                                beside the top-level list          204 each)
\                                               ``snapshot_post_overrun`` alone    199
model tests, encoder checks, register header                                       20, 16, 0.2
``make lint``                                   six runs at once                   309
``make elab``                                                                      1.3
``make formal``                                 ``FORMAL_JOBS=2``, 27 of 28 passed 2,174
voter check at the small and large sets         ``make regress-voters``            139
=============================================== ================================== ============

``field_place_frame`` ran into its limit of 1,200 s of wall time in that
``make formal``, as it did before at such loads, so the solvers' time of that
proof is not in the 2,174 CPU-seconds. ``make test`` itself was stopped
after its first 13 top-level cases and 12 deliberate bugs, because at that
load the whole list would have taken several hours. The other cases above
ran with the same runner options on the same build, and every case and
deliberate bug above passed or was caught, but for the listed known failures
``encoder_accuracy_b`` and ``record_count_unchecked``.

Loaded figures run high. Added up part by part, version 1.4's ``make test``
comes to about 1.7 times the 142 CPU-minutes of its idle run, so we scale
the figures above by about 0.6 for an idle machine. On that scale the
eleven runs that moved to ``make regress`` ("Where the tests run") take
about 15 CPU-minutes out of ``make test``, and the voter check at two sets
about 1.5 out of ``make formal``. A two-core run on an idle machine should
then take:

================= ============ ===================================================
Step              CPU-minutes  From
================= ============ ===================================================
``make test``     137          142 in the run of version 1.4, less about 16 for
                               the -O2 build and 5 for the early stop of the
                               deliberate bugs, plus about 31 for what came
                               since (ten short cases, two 20,000-crossing runs,
                               three testbenches, four deliberate bugs), less 15
                               for the eleven runs moved
``make formal``   27           29 in the run of version 1.4, less
                               ``report_once`` and the voter check at the
                               small and large sets
``make mutants``  10           about 9 in the run of version 1.4, and six rows
``make lint``     4            the measurement above, scaled
the rest          1            coverage report, elab, package checks
whole run         about 179    about 90 minutes with both cores busy
================= ============ ===================================================

This is an estimate, not a measurement, and the scale factor alone makes it
uncertain by about 10%. The version 1.4 run used 185 CPU-minutes in 93
minutes, so both cores were busy nearly all the time, and the wall time
follows the CPU time closely. Without the
moves the run would take about 196 CPU-minutes (some 99 minutes), so the
moves bring it back to about the 90 minutes, but not near the aim of 150
CPU-minutes. What version 1.5 added costs more than the 15 CPU-minutes
allowed for it when that aim was set: its short generator and snapshot cases
take about 2 to 6 loaded CPU-minutes each, where the earlier short cases
take about one, and ``tb_mt_snapshot`` takes 6. No other part of ``make test``
repeats a test at the defaults. What else could go, and what it would cost:

- ``soak`` and ``soak_threshold`` at seed 1, about 4 CPU-minutes. They are the
  only runs in CI that mix every kind of event at random, and ``make
  regress`` already runs the soak list at ten other seeds.
- The nine cases at the small and large sets, about 14 CPU-minutes. CI would
  then run no top-level case away from the defaults.

A compile cache for the stimulus pass in the team's simulator does not help
either. Its key holds the seed and the plus-arguments, so a stimulus pass
used the cache only when the same case ran again (1.3 instead of 2.9
CPU-seconds), never for another case.

Encoder checks
--------------

Two checks look at the encoder from outside the reference model, in both
topologies: A (mode 0, ternary weights) and B (mode 5, 4-bit weights). Both
live in ``dv/encoder`` (Python package ``mtencoder``) and run in ``make test``
as ``encoder_onnx`` and ``encoder_accuracy``, with their own unit tests as
``encoder_units``. They need the ``onnx`` and ``onnxruntime`` packages.
``encoder_onnx`` takes about 3.4 CPU-seconds and ``encoder_accuracy`` about
2.0, of which topology B adds about 1.7 in all.

Integer ONNX graph
~~~~~~~~~~~~~~~~~~

We build the encoder as an ONNX graph in memory from the programmed weight
bytes, which the check unpacks with its own decoder, and run it in
onnxruntime. B's 4-bit weights are held in int8 like A's ternary ones. Every
step is an integer operator:

======================== =====================================================
Step                     Operators
======================== =====================================================
convolution              Reshape to 3 x 4 x 4, ConvInteger (uint8 fractions,
                         int8 weights, stride 2, padding 1), Clip to the
                         signed ACC_W range
ReLU, shift, saturation  Max with 0, Cast to uint32, Add of the half,
                         BitShift right by CONV_SHIFT, Min with 255
dense                    MatMulInteger (uint8 activations, int8 weights),
                         Clip to the signed ACC_W range
quantizer                Max with 0, Mul by DENSE_SCALE, Add of the half,
                         BitShift right by DENSE_SHIFT, Min with 2^LW - 1
======================== =====================================================

The graph's convolution sums A, activations, dense sums B and latents are
compared crossing by crossing with the model's ``conv_sums``, ``convolve``,
``dense_sums`` and ``dense``. A second graph holding only the MatMulInteger
and its clamp takes the model's own activations, so that a fault in the dense
sums shows up apart from the activation step.

Each setting gets 2,053 crossings: random charge codes, sparse codes,
synthetic showers, random fractions, all fractions at 255, each cell alone at
255 and each plane at 255. The settings (seed 7) are:

========= ======= ==============================================================
Topology  ACC_W   Settings
========= ======= ==============================================================
A         16      all weights 00, all 10 (both read as 0), all +1, all -1,
                  convolution +1 with dense -1, and eight random sets with 25
                  to 100% nonzero weights (13 settings, 26,689 crossings)
B         16, 14  all 0, all -8, all +7, convolution +7 with dense -8,
                  alternating +7 and -8 along the weight index and the same
                  starting with -8, all +7 with CONV_SHIFT 8, DENSE_SCALE 1 and
                  DENSE_SHIFT 6, and eight random sets with 25 to 100% nonzero
                  weights, every nonzero code equally likely (15 settings,
                  30,795 crossings at each ACC_W)
========= ======= ==============================================================

The uniform settings have no shift, scale 15 and LW 9, except the shifted
one, whose shifts let a clamped sum show in the activations and latents. The
random sets have random shifts, scales, widths and gains. B runs at the
default ACC_W of 16, where its convolution sums clamp, and at 14, where its
dense sums clamp as well. A's sums never reach the clamp, so A runs at 16
only.

The check fails on any mismatch, on a sum of A outside 14 signed bits or a
sum of B outside the signed ACC_W range, and when a run never saw a negative
convolution sum, a saturated activation and a nonzero dense sum and latent.
For B it also fails when a run never saw convolution sums clamped at both
ends, and at ACC_W 14 dense sums clamped at both ends. In the last run B's
convolution sums sat on the clamp 80 times at ACC_W 16 and 25,550 times at
ACC_W 14, and its dense sums 64,153 times at ACC_W 14. Every stage matched on
all crossings.

``python3 -m mtencoder.sums --model DIR`` runs the check against the
``mtmodel`` package in DIR. Against a copy of the model with one convolution
weight sign flipped, the convolution sums differ on 11,912 crossings and the
check fails. These copies of the model fail it on B:

=========================================== ==================================
Change to the model                         Crossings whose sums differ
=========================================== ==================================
no clamp                                    17 (convolution) at ACC_W 16,
                                            1,771 and 4,422 (dense) at 14
the two nibbles of a byte swapped           20,514 (convolution) at each width
nibbles read as unsigned                    22,459 (convolution) at each width
=========================================== ==================================

Floating-point network on showers
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The floating-point network uses the same weights, shifts and scales and the
same calibrated energies E_i as the integer path, and rounds nowhere in
between. Its fractions are E_i x 256 / S, saturated at 255 like the
normalizer's. The activation is min(255, max(A, 0) / 2^CONV_SHIFT) and the
latent is min(2^LW - 1, max(B, 0) x DENSE_SCALE / 2^DENSE_SHIFT). It has no
clamp to ACC_W. A latent counts as within 1 LSB when the integer latent of
the reference model differs from the real one by at most 1.

The showers are drawn as follows. The expected energy of each cell is the
share of a Gaussian spot that falls in it, and the cell energy is then drawn
as a Poisson count of 4-unit quanta, plus a noise count of mean 0.2 quanta in
every cell. Each energy is divided by the cell's gain and turned into a charge
code by the code format (mantissa truncated, saturated at 0x7F).

=========================== ===================================================
Shower parameter            Distribution
=========================== ===================================================
energy                      200 to 200,000 units, uniform in log
centre (row, column)        each uniform in -0.5 to 3.5, so spots can leak out
width (sigma)               0.5 to 1.5 cells in plane 0, 30% wider per plane
depth of maximum            plane 0 to 2, Gaussian profile of sigma 0.8 planes
gain                        870 to 1178 per cell, uniform (seed 11)
=========================== ===================================================

The encoder is programmed the way a user would set it up for such showers,
with the same rule in both topologies. The weights are random (seed 11, drawn
after the gains, so both topologies see the same gains and showers). A's are
ternary with half of them nonzero, and B's take each of the 16 codes from -8
to +7 with equal chance. LW is 5, the reset value, which fills the reset
payload of 80 bits. The shifts and scales come from 1,000 calibration showers
(seed 12), separate from the 10,000 measured ones (seed 13):

* CONV_SHIFT[f] is the smallest shift that keeps the largest positive sum of
  filter f at 255 or below after rounding.
* DENSE_SCALE[j] and DENSE_SHIFT[j] give the largest ratio scale / 2^shift
  that maps the largest positive B_j to at most 2^LW - 1.

The target of 99% applies to the programmed width of 5 in each topology, and
``encoder_accuracy`` fails when either topology is below it. B is below it,
so ``encoder_accuracy`` fails today. ``make encoder-accuracy`` prints the
figures at every latent width, each with shifts and scales from the same rule,
and for B also at ACC_W 14:

==== ============ ========== ======== ============ ========== =========
LW   A within     A of       A worst  B within     B of       B worst
     1 LSB        nonzero    error    1 LSB        nonzero    error
==== ============ ========== ======== ============ ========== =========
3    100.00%      100.00%    0.95     99.98%       99.96%     1.54
4    99.97%       99.94%     1.49     99.73%       99.35%     3.19
5    99.33%       98.75%     2.60     97.81%       94.78%     5.88
6    94.24%       89.36%     5.00     91.68%       80.21%     12.39
7    81.37%       65.68%     8.99     81.42%       56.10%     25.78
8    66.93%       39.22%     17.99    71.77%       33.56%     52.55
9    56.91%       20.85%     35.97    65.15%       18.17%     106.11
==== ============ ========== ======== ============ ========== =========

"Of nonzero" counts only the latents that are nonzero in either path, and the
worst error is in LSB. About 46% of A's latents and 58% of B's are zero in
both paths, mostly through the ReLU, and count as within 1 LSB. Nearly all of
the error comes from the 8-bit fractions. When the floating-point network is
given the normalizer's integer fractions instead of E_i x 256 / S, every
latent of A and 99.99% of B's at LW 5 are within 1 LSB. At widths of 6 and
more the latent step is finer than the error that the fraction rounding leaves
in B, so the 99% figure is met only at LW 3 to 5 in A and at LW 3 and 4 in B
with this rule.

No sum of the measured showers reaches the clamp in B, even at ACC_W 14. The
largest is 3,559 in magnitude, against 8,191 at ACC_W 14, so B's figures at
ACC_W 14 are those at 16.

Mutants
-------

To see whether the tests would notice a real bug, we plant one-line faults in
the RTL and check that a test fails. The faults are kept in
``dv/mutants/table.tsv``, one row each, with the unit, the file, the kind of
logic (control or datapath), the operator, the test that should catch it and
the exact old and new text of the line. They are deliberate bugs for the tests
only. ``make mutants`` applies each one to a copy of the tree in the build
folder and never to ``rtl/`` itself.

The requirements ask for 30 rows across the twelve units. Each unit has a
fixed share of two or three rows, and a fixed number of them must be control
logic, so that half of the 30 are control. The eight units of the encoder
path were drawn first (20 rows) and the four selection and buffer units when
their own tests passed. The shares are:

============== ================================================================ ==== =======
Unit           Files                                                            Rows Control
============== ================================================================ ==== =======
time_base      mt_time_base                                                     3    2
link_aligner   mt_link_aligner, mt_link_lock                                    3    2
unpack_calib   mt_unpack_calib                                                  2    1
normalizer     mt_normalizer, mt_reciprocal                                     2    1
conv_engine    mt_conv_engine, mt_digit_sum, mt_booth_recode, mt_csa_tree       2    0
dense_quant    mt_dense_quant                                                   2    1
threshold_sel  mt_threshold_sel                                                 3    1
best_choice    mt_best_choice                                                   3    1
stc_repeater   mt_stc_repeater                                                  2    1
payload_buffer mt_payload_buffer, mt_record_bounds, mt_record_cut,              2    2
               mt_population_count
packer         mt_packer, mt_field_place, mt_field_cover, mt_crc_tree           3    1
cfg_rad        mt_cfg modules, mt_commit_ctrl, mt_i2c_target, mt_event_counters 3    2
reset_sync     mt_reset_sync                                                    3    1
============== ================================================================ ==== =======

A unit's files follow its instance tree. ``mt_energy_code`` is shared by
three units and belongs to none of them. Rows are drawn with
``dv/mutants/draw.py UNIT`` and are never changed. A fix may add rows
written by hand for the faults it guards against ("Rows of the lock rule"
below). A row only leaves the table if it no longer builds or its line
is gone, and the next draw for that unit then adds one new row to fill its
share again.

Drawing rows
~~~~~~~~~~~~

``draw.py`` lists the logic lines of a unit's files (assignments, if
conditions, case items and the continuation lines of these). Declarations,
port lists, instance connections, loop headers, constant functions and
generate conditions are left out, and so is any line whose text appears twice
in its file, because a row finds its line by its text. The operators that can
change a width (``swap_add_sub``, ``constant_off_by_one`` and
``signal_to_zero``) are not used inside a concatenation that spans lines. A line counts as
control when it names a signal on the d, q or en pin of an ``mt_tmr_reg`` in
the same file, a token line bit (``tok_*``), the reset (a ``rst*`` name, or a
signal that a ``rst*`` output is assigned from as it is), or a signal whose name
contains state, lock, commit, count, phase, valid, armed or window. Every
other line is datapath.

The lines are shuffled by ``shuf`` with a random source that is a SHA-256
stream of a fixed seed and the unit name, so the same RTL always gives the
same rows. We walk the shuffled list and take lines until the unit's control
and datapath quotas are full. For each line the operators are tried in an
order shuffled the same way (seeded by the file and the line), and the first
one that changes the line is used. The operators are:

Rows for a later change are drawn only on the lines that the change added or
rewrote. ``draw.py --changed-since COMMIT --rows N --control-rows M UNIT``
takes the unit's logic lines that ``git diff`` shows as new since COMMIT and
picks N rows, M of them control, by the same shuffle and operators. The six
rows of encoder topology B (M33 to M38) were drawn this way since the commit
before the topology, two for each of the conv engine, the dense engine and
the configuration unit, one of each pair control. The six rows of the
automatic mode choice (M39 to M44) were drawn in one run over the four units
whose files that change touched, since the commit before it::

  dv/mutants/draw.py --changed-since b936ce0 --rows 6 --control-rows 3 \
      threshold_sel payload_buffer packer cfg_rad

Four rows fell in the payload buffer, one in the selector and one in the
configuration unit.

The six rows of the frame CRC release (M45 to M50) were drawn the same way,
once all of its RTL was in, over the three units whose files it changed. Its
two new files joined their units first, ``mt_crc_tree`` the packer and
``mt_population_count`` (the map count of the buffer's bypass) the payload
buffer::

  dv/mutants/draw.py --changed-since 11cbfb8 --rows 6 --control-rows 3 \
      payload_buffer packer cfg_rad

Two rows fell in the packer, one in the buffer and three in the
configuration unit, which hold the three control rows.

=================== ==================================================
Operator            Change
=================== ==================================================
negate_condition    ``if (c)`` becomes ``if (!(c))``
swap_equality       ``==`` and ``!=``
swap_relation       ``<`` and ``<=``, ``>`` and ``>=``
swap_add_sub        binary ``+`` and ``-``
swap_and_or         binary ``&`` and ``|``
swap_logical        ``&&`` and ``||``
constant_off_by_one a sized constant plus one (minus one at its maximum)
index_off_by_one    a single-bit index minus one (plus one for index 0)
signal_to_zero      the first signal on the right-hand side becomes ``1'b0``
swap_mux_arms       the two arms of ``?:`` change places
drop_inversion      the first ``~`` or ``!`` is removed
drop_term           one term of an AND or an OR is removed (rows written
                    by hand)
drop_arm            one arm of a ``?:`` is removed with its condition
                    (rows written by hand)
add_clear           a statement that clears a register's next value is
                    added to the line (rows written by hand)
=================== ==================================================

Running them
~~~~~~~~~~~~

Every test named in the table must pass on an unmutated copy of the tree
before any of its rows counts. Each row then gets its own copy under
``$(BUILD)/mutants``, where the new text goes on the line whose text matches
the row's old text exactly. The test is built with the simulator's build-only
option and run through the same Makefile target as in ``make test``.
``MUTANT_UNITS`` lists the units whose rows run (all thirteen), and
``MUTANT_TIMEOUT`` is the wall-clock limit of one test in seconds.

The unmutated tests and the rows share one queue of ``JOBS`` runs at a time,
ordered longest first by the wall times in ``dv/mutants/seconds.tsv``, so
that both jobs stay busy to the end. A test missing from that file is taken
as the longest. A row starts only after its own test has passed unmutated.
When an unmutated test fails, no new run starts, and the target fails once
the running ones have ended.

A mutated copy runs with ``STOP_AT_FIRST_ERROR=1``, so its simulation ends at
the first ``$error``, ``$fatal`` or failed assertion, and the top-level
scoreboard ends the run at its first mismatch (``+stop_at_first_error``).
This changes no verdict, because a single error already fails a test, but a
killed row no longer runs to the end of its test. The unmutated runs keep
the command of ``make test``.

Two of the tests that rows name also run in ``make test`` in the simulator
with the same command: ``tb_mt_cfg_rad`` and ``tb_mt_link_aligner``
(recorded there as ``tb_mt_link_aligner_sim``). ``make test`` writes
``$(BUILD)/test_sources.txt`` with a SHA-256 fingerprint of the files that a
copy takes (``Makefile``, ``tools``, ``rtl`` and ``dv``) and the record
name, test and command of each simulator run of a unit testbench. It keeps the file only when the
fingerprint at its end equals the one at its start. ``make mutants`` takes a
test's unmutated verdict from ``$(BUILD)/results.txt`` only when the
fingerprint still matches the tree, the command is the one it would run
itself and the record is a single PASS. In every other case, and always
without a ``make test`` before it in the same build folder, it runs the test
itself. ``top_stc_long`` runs in Verilator in ``make test`` and in the
simulator here, so it always runs again.

Every run prints one line when it ends, with its outcome, wall time and CPU
time (user and system of the make call and everything it waited for), and
``$(BUILD)/mutants/results.tsv`` holds the same for every row. A test that
fails, including on its own cycle watchdog, kills the row. The outcomes are:

============= =============================================================
Outcome       Meaning
============= =============================================================
killed        the test failed with the fault in place
survived      the test passed with the fault in place
equivalent    survived, and its proof in ``dv/mutants/equivalent`` passed
gone          the old text is not found in the file, or found more than once
build_failure the copy does not build
timeout       the test ran past ``MUTANT_TIMEOUT``
error         the test left no verdict
============= =============================================================

The target fails unless every row is killed, equivalent or waived. At most two
rows may be waived, each with its reason in ``dv/mutants/waivers.tsv``. There
are none today, and the file is absent. A row that is gone or does not build also fails the target
until it is taken out of the table.

A survivor gets a new test case, with expected values from the specification,
or a proof that the fault changes nothing at the unit's outputs. We write the
proof as a miter for SymbiYosys, with the original and the mutated module side
by side, reset together and driven by the same free inputs, and every output
asserted equal. We tried eqy on M01 first. It matches registers by name and
compares their next-state logic, so it reported the partition of
``seen_zero_next`` as not equivalent, although the value it writes is never
read. The miter also asserts the invariant that makes the proof go through by
induction, and the runner only counts a full proof (a bounded or unknown
result is no proof).

Results
~~~~~~~

``make mutants JOBS=4`` ran the 30 rows in 105 s of wall-clock time: 29 were
killed and one (M01) is proved equivalent. M16, a packer row drawn before the
packer gained the selection payloads, left the table because its line is gone,
and M26 took its place. M20 survived at first, because no test flipped a copy
of the held-write register in the configuration bank. The configuration
unit's testbench now does and expects one more control upset, which kills it.
M04 zeroed the aligner's strobe flop, which the valid bits of the captured
words replaced, so it left the table and M32 was drawn in its place. The
aligner's three rows were then run alone (``run_mutants.py --units
link_aligner``), and all three were killed. M06, which let an offset lock
without qualifying on the crossing, left the table when the compare tree of
the lock rule replaced its line. The aligner's later rows are in "Rows of the
lock rule" below.

===== ============== ======== ==================== ==========
Row   Unit           Kind     Test                 Outcome
===== ============== ======== ==================== ==========
M01   time_base      control  tb_mt_time_base      equivalent
M02   time_base      control  tb_mt_time_base      killed
M03   time_base      datapath tb_mt_time_base      killed
M05   link_aligner   control  tb_mt_link_aligner   killed
M07   unpack_calib   datapath tb_mt_unpack_calib   killed
M08   unpack_calib   control  tb_mt_unpack_calib   killed
M09   normalizer     datapath tb_mt_normalizer     killed
M10   normalizer     control  tb_mt_normalizer     killed
M11   conv_engine    datapath tb_mt_conv_engine    killed
M12   conv_engine    datapath tb_mt_conv_engine    killed
M13   dense_quant    datapath tb_mt_dense_quant    killed
M14   dense_quant    control  tb_mt_dense_quant    killed
M15   packer         datapath tb_mt_packer         killed
M17   packer         control  tb_mt_packer         killed
M18   cfg_rad        control  tb_mt_cfg_rad        killed
M19   cfg_rad        control  tb_mt_cfg_rad        killed
M20   cfg_rad        datapath tb_mt_cfg_rad        killed
M21   best_choice    datapath tb_mt_best_choice    killed
M22   best_choice    control  tb_mt_best_choice    killed
M23   best_choice    datapath tb_mt_best_choice    killed
M24   stc_repeater   datapath top_stc_long         killed
M25   stc_repeater   control  top_stc_long         killed
M26   packer         datapath tb_mt_packer         killed
M27   threshold_sel  datapath tb_mt_threshold_sel  killed
M28   threshold_sel  control  tb_mt_threshold_sel  killed
M29   threshold_sel  datapath tb_mt_threshold_sel  killed
M30   payload_buffer control  tb_mt_payload_buffer killed
M31   payload_buffer control  tb_mt_payload_buffer killed
M32   link_aligner   datapath tb_mt_link_aligner   killed
M33   conv_engine    datapath tb_mt_conv_engine    killed
M34   conv_engine    control  tb_mt_conv_engine    killed
M35   dense_quant    datapath tb_mt_dense_quant    killed
M36   dense_quant    control  tb_mt_dense_quant    killed
M37   cfg_rad        control  tb_mt_cfg_rad        killed
M39   payload_buffer datapath tb_mt_payload_buffer killed
M40   threshold_sel  datapath tb_mt_threshold_sel  killed
M41   payload_buffer datapath tb_mt_payload_buffer killed
M42   payload_buffer control  tb_mt_payload_buffer killed
M43   cfg_rad        control  tb_mt_cfg_rad        killed
M44   payload_buffer control  tb_mt_payload_buffer killed
M45   packer         datapath tb_mt_packer         killed
M46   packer         datapath tb_mt_packer         killed
M47   payload_buffer datapath tb_mt_payload_buffer killed
M48   cfg_rad        control  tb_mt_cfg_rad        killed
M49   cfg_rad        control  tb_mt_cfg_rad        killed
M50   cfg_rad        control  tb_mt_cfg_rad        killed
===== ============== ======== ==================== ==========

The six rows of topology B were first run with their units' older rows
(``run_mutants.py --units "conv_engine dense_quant cfg_rad"``, 13 rows, two
at a time), and all 13 were killed in 397 s. M33 drops an inversion in the
first carry row of the digit-sum tree's subtraction, M34 moves the conv engine's high-digit
pass flag one position early, M35 removes the dense engine's clamp, M36 takes
a batch's weights as an AND of the batch selects, M37 turns the payload
rule's OR into an AND, and M38 made the table check see no encoder mode. M38
left the table when the automatic modes rewrote its line.

M39 makes the whole record's length mask one bit long, M40 gives the
automatic choice a cell count of zero, M41 resets the choice to 1, M42 drops
the test of the record's length against P, M43 refuses LOCK_N 1, and M44
drops the owed truncation flag from the frame. In their first run, with the
unit tests of the automatic modes merged, M39 and M43 survived. The buffer's
testbench set record bits above the length at random places, and none fell on
the first bit past it, the only one that M39 lets through. The configuration
unit's testbench checked LOCK_N 0 but not 1. Half of those record bits now
sit on the first bit past the length, and the table check test has a LOCK_N 1
case, so both are killed. M41 and M42 are killed by the buffer's formal twin
(``a_formal_record_choice``), M43 by the configuration checker's CHECK_STATUS
assertion, and M39, M40 and M44 by their testbenches' own comparisons.
``make mutants JOBS=2 SIM_THREADS=1`` then ran all 41 rows in 154 s of wall
time and 5.6 CPU-minutes, at a load average of about 20 on the shared
machine: 40 were killed and M01 was proved equivalent.

The six rows of the frame CRC release were committed to the table before any
of them ran. M45 turns the OR that puts the CRC into the output register into
an AND, M46 never places the CRC, M47 feeds zeros to the population count of
the bypass's map count, M48 leaves CHECK_STATUS bit 5 at 0, M49 reads every
field start of the shadow as 0, and M50 applies the frame counter clear on a
write to any address but FRAME_COUNTER_CLEAR. A table that holds only some
rows (the header line and those rows) runs them alone::

  SIM_THREADS=1 dv/mutants/run_mutants.py --units "payload_buffer packer cfg_rad" \
      --table NEW_ROWS.tsv --build build/mutants --jobs 2

That run, on the RTL of commit 301933c at a load average of about 20, killed
all six in 112 s of wall time and 147 CPU-seconds, most of it the unmutated
``tb_mt_cfg_rad`` (90 s). The packer's testbench caught M45 on its first
frame and M46 on a frame with the CRC field enabled, the buffer's formal twin
(``a_formal_record_choice``) caught M47 on a record cut flag that the
frame should not carry, the configuration checker's CHECK_STATUS
assertion caught M48, and the
configuration unit's testbench caught M49 on its shadow read-back and M50 on
its frame counter reads. No row survived, so none needed a new test, a proof
or a waiver.

The time of ``make mutants JOBS=2`` on two cores (``taskset -c 6,7``, no
``make test`` before it, so every unmutated test ran) was measured before and
after the shared queue, the stop at the first error and the reuse of
``make test``'s verdicts. Other jobs kept the load of the 8-core machine at 14
to 36, so the same unmutated test took 128 s in one run and 350 s in the
other. Both runs killed 35 rows, and M01 was proved equivalent.

=============================== ================== ==================
Part                            Before             After
=============================== ================== ==================
``tb_mt_cfg_rad`` unmutated     350 s, 209 CPU-s   128 s, 126 CPU-s
``top_stc_long`` unmutated      510 s, 428 CPU-s   393 s, 380 CPU-s
its own five rows               1,047 s, 1,041     383 s, 375 CPU-s
                                CPU-s
``top_stc_long``'s two rows     660 s, 655 CPU-s   51 s, 48 CPU-s
the 29 other rows and 10 tests  128 CPU-s          54 CPU-s
whole target                    1,517 s, 41.3      510 s, 16.5
                                CPU-minutes        CPU-minutes
=============================== ================== ==================

Before, the unmutated tests ran in name order, so ``top_stc_long`` started
last and the rows waited about 8.5 minutes for it. A killed row of
``tb_mt_cfg_rad`` ran to the end of its test with thousands of errors, and a
row of ``top_stc_long`` ran all 20,000 crossings, where now the repeater's
checker stops it at the first wrong super-trigger-cell field. The CPU time of
the 29 other rows leaves out M01's proof before, which is counted after. The
whole run is now bounded by ``top_stc_long`` unmutated and one of its rows.
After a ``make test`` on the same files, ``tb_mt_cfg_rad`` and
``tb_mt_link_aligner`` are not run again.

M01 sets the seen-zero bit of the time base to 1 instead of 0 at phase 12. The
next cycle is always phase 0, where the bit is written again before anything
reads it, and ``M01.sby`` proves this for every input sequence after reset.

Rows of the lock rule
~~~~~~~~~~~~~~~~~~~~~

The lock rule of the link aligner (doc/interface.rst, "Qualifying offsets"
and "Lock and loss") counts a crossing only when its three captured words are
valid, lets a restart onto a new stream count from T + 3, locks to an
offset only on the third quiet crossing in a row that this offset leads with
its run at LOCK_N, and drops a lock when another offset's run reaches 7. Its
rows sit on lines that the rule added or rewrote, and come in five sets:

* M67 to M71, M73 and M74 were written by hand for the faults of the compare
  tree, the valid words and the restart onto a new stream. M66 and M72, on
  the lock condition of the single longest run, left the table when the
  quiet count replaced that line.
* M75 to M82 were drawn on the lines of the quiet count and the follower
  drop::

    dv/mutants/draw.py --changed-since d66c6f2 --rows 8 --control-rows 4 \
        link_aligner

* M83 to M87 were written by hand for the faults that the quiet count and
  the follower drop guard against.
* M88 to M91 were drawn on the lines of the quiet count's first bit, which
  tells whether the same offset leads again::

    dv/mutants/draw.py --changed-since 092d76b --rows 4 --control-rows 2 \
        link_aligner

* M92 to M99 were written by hand for the faults that the first bit guards
  against.

M77 and M83 keep their faults on the lines that the first bit rewrote.

Like the drawn rows, they are deliberate test bugs and never go into the
design. Each names the cheapest test that should catch it. The restart onto
a new stream only happens with the pattern generator, and
``tb_mt_pattern_gen`` is the one unit testbench that drives it.

===== ===================================================== ================== ==========
Row   Fault                                                 Test               Outcome
===== ===================================================== ================== ==========
M67   equal runs never tie a node, so a tie can be quiet    tb_aligner         killed
M68   ``>`` turned to ``>=`` in the compare of a node       tb_aligner         equivalent
M69   a crossing counted without its three valid words      tb_aligner         killed
      (``~restart_stream`` alone)
M70   a restart onto a new stream leaves the valid bits of  tb_mt_pattern_gen  killed
      prev and prev2 set
M71   a restart onto a new stream counts T + 1              tb_aligner         killed
M73   ``restart_stream`` of every link tied to 0 in         tb_mt_pattern_gen  killed
      ``mt_link_aligner``
M74   a node keeps the offset of its shorter run            tb_aligner         killed
M75   a dropped lock keeps its lock flag                    tb_mt_link_aligner killed
M76   the first quiet crossing fills the quiet count        tb_mt_link_aligner killed
      (``==`` turned to ``!=``)
M77   the upset flag takes the mismatches of the loss count tb_mt_link_aligner killed
      and of the run counters only when both are set
M78   a search that does not lock sets the lock flag        tb_mt_link_aligner killed
M79   a node of the pair tree reports a pair for a single   tb_mt_link_aligner killed
      run of 2 or more
M80   the follower test masks offset 0 instead of the lock  tb_mt_link_aligner killed
      offset
M81   a node of the pair tree passes on a pair from below   tb_mt_link_aligner killed
      only when both inputs report one
M82   every lock goes to offset 0                           tb_mt_link_aligner killed
M83   the lock without its quiet count term, so the first   tb_aligner         killed
      quiet crossing locks
M84   no drop beside a second follower                      tb_aligner         killed
M85   a lock clears the runs (``add_clear``)                tb_aligner         killed
M86   the pair tree without its term for two long runs      tb_aligner         killed
      that meet in a node
M87   the follower test without the lock offset's mask, so  tb_aligner         killed
      the lock offset's own run of 7 drops the lock
M88   the first bit is never set                            tb_mt_link_aligner killed
M89   ``>=`` turned to ``>`` in the compare with LOCK_N     tb_mt_link_aligner killed
M90   the lock and every decision while locked set the      tb_mt_link_aligner killed
      first bit
M91   the quiet count steps on crossings that are not quiet tb_mt_link_aligner killed
      and clears on quiet ones
M92   the lock without the same leader (the rule of commit  tb_aligner         killed
      5cbb9fc)
M93   the first bit's register always takes 0               tb_aligner         killed
M94   a run of 2 is always the same leader                  tb_aligner         killed
M95   only a run of 3 or more is the same leader            tb_aligner         killed
M96   ``>`` turned to ``>=`` in the same-leader test        tb_aligner         killed
M97   every quiet crossing sets the first bit               tb_aligner         killed
M98   another leader adds one to the quiet count instead of tb_aligner         killed
      setting it to 1
M99   the first bit alone makes the same leader             tb_aligner         killed
===== ===================================================== ================== ==========

The aligner's 34 rows (M05, M32 and the 32 above) run alone with::

  make mutants MUTANT_UNITS=link_aligner

On commit b7705a8, whose RTL differs from that of b279488 only in the line
breaks of the lock condition, 33 rows were killed and M68 was proved
equivalent, in 31 s of wall time and 146 CPU-seconds with four jobs. Of the
new rows, the proof's twin in ``tb_mt_link_aligner``
(``mt_formal_link_lock_checker``) caught M88 and M90 with
``a_quiet_first_follows_model`` and M91 with ``a_quiet_follows_model``, and
the test's own lock check caught M89. In ``tb_aligner``
``mt_link_aligner_checker`` fired first on every hand-written row:
``a_lock_to_leader`` on M83 and M92, ``a_quiet_first`` on M93 and M97, and
``a_quiet_count`` on M94 to M96, M98 and M99.

On the RTL of commit 5cbb9fc the testbenches' own checks caught M05, M75,
M77, M78 and M80 in ``tb_mt_link_aligner``, M77 on the upset flag of a
flipped run counter. The twin there caught M32 on the run counters, M76, M79
and M81 on the quiet count, and M82 on the lock offset. In ``tb_aligner``
the checker caught M67, M69, M71 and M86 with ``a_quiet_count``, M74 with
``a_lock_to_leader``, M84 with ``a_drop_rule``, M85 with
``a_lock_clears_counts`` and M87 with ``a_runs_count``. In
``tb_mt_pattern_gen`` it caught M70 with ``a_stream_restart_keeps_cur`` and
M73 with ``a_runs_count``. With both aligner checkers left out of copies of
the three testbenches, the tests' own comparisons still killed every row of
that commit but M68 and M71. On commit b279488 the 14 new or moved rows
(M77, M83 and M88 to M99) were run the same way, and the tests' own
comparisons killed all but M90: ``copy_misses_once`` fails under M83 and
every hand-written row, and ``tb_mt_link_aligner``'s own lock check under
M92 to M99. The older rows were not run again without the checkers.

M90 writes a set first bit only where the quiet count is 0, and the bit is
read only while the count is 1 or more, so it changes no output. The
checkers pin the bit to the model's value, which is 0 there, and that is
what kills the row.

M71 counts T + 1, whose prev and prev2 are words of the old stream. A
restart clears the runs and the quiet count before T + 1 is decided, so
counting that crossing cannot reach a lock, and T + 2, which has only two
valid words, sets the runs and the quiet count of both designs back to 0.
In ``tb_aligner`` only the checker, which compares the runs, therefore
catches M71. A differential run of the
unit with and without M71, 5 seeds of 20,000 crossings each, saw no
difference at its outputs.

M68 changes only the offset that a node keeps when its two runs are equal.
That node is then tied, and so is every node above it that keeps its side,
so either a node above drops its offset or the root is tied, the crossing is
not quiet and the link does not lock. The tree's offset is written to the
lock offset only on a lock, so it is never read. ``M68.sby`` proves this for
every input sequence after reset, with the lock units of one link before and
after the fault side by side and every output and register, the quiet count
among them, asserted equal (k-induction in one step, 2 s). The same miter
fails on M74, where a bounded run finds a difference at step 7, so the proof
does compare the offsets.

Formal proofs
-------------

Some properties are easy to state and hard to hit in simulation, so we prove
them with SymbiYosys on the smallest design that carries each one. Every
harness in ``dv/formal`` instantiates the unchanged RTL, drives its inputs
freely (fast commands, strobes, link words, tables and records are
unconstrained unless listed below) and checks the property as an immediate
assertion. ``make formal`` runs all of them but ``field_crc_frame``,
``report_once`` and ``payload_buffer_order_wrap``, ``FORMAL_JOBS`` at a time,
and prints one line per proof. A proof that fails, times out (``FORMAL_TIMEOUT``,
1,200 s a proof, raised from 420 s when the payload buffer's bounded proof took 520 s on the loaded machine after the record length check went in) or ends undecided fails the target.

The last run was ``run_formal.py`` with one job on the RTL of the upset report
(the packer's accumulator and field, the configuration unit's report stages
and the reset synchronizer's settle flops), on the 8-core machine at a load
average of about 8 to 11 from other work. All 26 proofs and checks of
``make formal`` passed in 1,307 s of wall time, one after the other. The three
new report proofs took 74 s of it, so with the three jobs of CI the target
should grow by about half a minute over the 392 s of the frame CRC release.
The rows give the times of this run, and ``field_crc_frame``'s row that of
``run_formal.py --slow`` with one job on the same RTL, with the report field
among the fields (base case 4.6 minutes and induction step 5.8, side by
side).

========================== ====================== ======================================== ============= ========= ========
Proof                      Unit                   Property                                 Method        Result    Run time
========================== ====================== ======================================== ============= ========= ========
strobe_tokens              mt_conc (MAX_LINKS 4)  m_link_strobe is high exactly L cycles   induction     proved    20 s
                                                  after each token start of the time base,
                                                  and at no other time, across resets
strobe_ports               mt_conc (MAX_LINKS 4)  with free strobes and resets,            induction     proved    52 s
                                                  m_link_strobe is high exactly L cycles
                                                  after each crossing that the port
                                                  checker accepts from the pins, and at
                                                  no other time
time_base_tokens           mt_time_base           every token started at position 0        induction     proved    3 s
                                                  reaches position L exactly L cycles
                                                  later, and no two tokens start less than
                                                  13 cycles apart
cfg_check_fields           mt_cfg_check           every CHECK_STATUS bit follows its rule  k-induction,  proved    122 s
                           (MAX_LINKS 4)          for every mode code, with the frame CRC  6 steps
                                                  field among the fields, and for a table
                                                  the check passes no two enabled fields
                                                  share a bit and every enabled field
                                                  ends inside the enabled links
field_place_tag            mt_field_place (12-bit the packer's field shifter places every  induction     proved    3 s
                           value, 128-bit frame)  bit of the value at its start bit and
                                                  clears every other bit
field_place_mode           mt_field_place (3-bit  the same for the mode field              induction     proved    1 s
                           value)
field_place_payload        mt_field_place         the same for the payload field at        induction     proved    47 s
                           (128-bit value)        MAX_LINKS 4
field_place_frame          mt_packer (MAX_LINKS   for a table the check passes, every      k-induction,  proved    469 s
                           4)                     enabled field of a data frame holds its  8 steps
                                                  own value at its start bits in every
                                                  mode, with the mode field, record
                                                  pointer, truncation flag and payload of
                                                  modes 6 and 7 as the buffer's choice
                                                  gives them, also with the CRC and
                                                  report fields enabled
crc_tree                   mt_crc_tree (MAX_LINKS the CRC trees give the bitwise CRC of    k-induction,  proved    13 s
                           14)                    every message with at most one bit set,  1 step
                                                  at every OUT_LINKS
field_crc_frame            mt_packer (MAX_LINKS   for a table the check passes, the CRC    k-induction,  proved    352 s
                           4)                     field of every data frame equals the     8 steps
                                                  CRC trees' remainder of the frame as it
                                                  leaves, with the field's bits taken as 0
                                                  (``make formal-slow``, outside CI)
report_window              mt_packer (MAX_LINKS   the report bits of every data frame are  k-induction,  proved    14 s
                           4)                     the regions that pulsed in its window,   8 steps
                                                  and those of a training frame are its
                                                  training word, across training runs and
                                                  resets
report_once                mt_packer (MAX_LINKS   one pulse of one region in one cycle is  k-induction,  proved    15 s
                           4)                     carried by the first data frame that     8 steps
                                                  takes its report after it, and by no
                                                  other data frame ever (``make
                                                  formal-slow``, covered by
                                                  ``report_commit`` in CI)
report_contain             two mt_packer          with upset_report apart in one bit in    k-induction,  proved    45 s
                           (MAX_LINKS 4)          one cycle, the frames differ only in     8 steps
                                                  that region's report bit and a data
                                                  frame's CRC field, in one data frame at
                                                  most and in none with the field
                                                  disabled, and strobe, training flag,
                                                  upset and flag pulses are equal
frame_counters             mt_event_counters (5   every count follows reset, clear,        induction     proved    4 s
                           counters of 16 bits)   saturation at 65,535 and its event cycle
                                                  by cycle, and a clear wins over an event
snapshot_stop              mt_snapshot            an armed run writes every row of its     k-induction,  proved    2 s
                                                  entries at the ring pointer, stops       4 steps
                                                  exactly SNAPSHOT_POST entries after its
                                                  trigger entry and writes no row once
                                                  done or stopped until the next arm, and
                                                  the status registers follow, for every
                                                  POST, source and trigger kind and with
                                                  resets anywhere
prediction_check           mt_pattern_gen         at every capture the prediction flag and k-induction,  proved    2 s
                                                  the high and low failure bits are set    4 steps
                                                  exactly for words of entries staged for
                                                  a wrong number or in a slot that did not
                                                  own the memory, with free memory rows
payload_buffer             mt_payload_buffer      occupancy never exceeds BUF_DEPTH x P,   bound, 150    passed    468 s
                           (MAX_LINKS 4,          and a record is cut only with its own    cycles
                           BUF_DEPTH 4)           flag and the frame flag
payload_buffer_whole       mt_payload_buffer      in modes 6 and 7 each frame takes its    k-induction,  proved    376 s
                           (MAX_LINKS 4,          own crossing's record whole, or its      64 steps
                           BUF_DEPTH 4)           header alone when the record is bad,
                                                  nothing is queued and no frame is
                                                  flagged, and the record is chosen only
                                                  there and exactly when its cell count
                                                  is at most AUTO_MAX_CELLS
payload_buffer_rows        mt_payload_buffer      head, tail, append, read and write rows  induction     proved    8 s
                           (MAX_LINKS 5,          stay below the 10 RAM rows in every
                           BUF_DEPTH 4)           cycle after the first, reset included
payload_buffer_order       mt_payload_buffer      a chosen bit of a chosen record leaves   bound, 30     passed    243 s
                           (MAX_LINKS 4,          at its place in the stream, payload bits cycles
                           BUF_DEPTH 4)           above the frame's share are zero, the
                                                  share, occupancy and pointers follow the
                                                  queue, and every cut or discard is
                                                  flagged
payload_buffer_order_queue mt_payload_buffer      the same without the two payload-bit     k-induction,  proved    51 s
                           (MAX_LINKS 4,          checks: share, occupancy, pointers, cut  16 steps
                           BUF_DEPTH 4)           counts and flags follow the queue
payload_buffer_order_wrap  mt_payload_buffer      the same checks as payload_buffer_order, bound, 29     undecided see
                           (MAX_LINKS 4,          from an empty queue at a free stream     cycles                  below
                           BUF_DEPTH 4)           position with tokens one slot apart,
                                                  which fills the queue and reads it back
                                                  across the RAM's end (``make
                                                  formal-long``, outside CI)
link_lock                  mt_link_lock           the valid bits, run counters, quiet      induction     proved    133 s
                                                  count, lock flag, lock offset and loss
                                                  count follow a model of the lock
                                                  rules, a link locks only after three
                                                  calm crossings with one leader and no
                                                  second run of 2 or more, a rival run of
                                                  7 drops a held lock, a drop clears the
                                                  runs, runs count only crossings with
                                                  three valid words and no stream
                                                  restart, which leaves only cur valid,
                                                  and delivery and the error flag follow
                                                  the lock
link_lock_steady           mt_link_lock           a steady pattern never locks a link,     induction     proved    see
                                                  from the first captured word on, at                              below
                                                  any LOCK_N and with missing strobes
flip_tmr                   mt_tmr_reg (4 bits)    one flipped bit in one copy never        k-induction   proved    <1 s
                                                  changes q
flip_dice                  mt_dice_bit            one flipped copy never changes q         k-induction   proved    <1 s
flip_reset_sync            mt_reset_sync          one flipped chain or settle flop never   k-induction   proved    1 s
                                                  asserts or releases the voted reset,
                                                  mismatch is high exactly in the cycles
                                                  of the specification, and chains
                                                  released an edge apart raise none
voter_readers              mt_conc (default,      every copy flop of a voted cell is read  check of the  passed    see
                           small and large lint   only by that cell's voter and mismatch   elaborated              below
                           parameters)            gates, q is the majority of the copies   netlist
                                                  and mismatch their disagreement, every
                                                  mismatch reaches only the upset flags
                                                  and its own region's report bit, and
                                                  the report reaches only the packer
========================== ====================== ======================================== ============= ========= ========

"Induction" is ABC's PDR, which proves the property for every reachable state.
"k-induction" is the SMT engine's, with 20 steps unless stated. A bound
checks every trace of that many cycles from reset (from its own start state
for ``payload_buffer_order_wrap``) and says nothing beyond it.

Processor time
~~~~~~~~~~~~~~

CI's budget is counted in processor time, so we measure ``make formal`` by
the CPU time (user and system) of ``make formal FORMAL_JOBS=2``, which
includes every solver that SymbiYosys starts. The wall times of these runs
mean little, because the machine was shared with other work at a load
average of 5 to 44 on 8 cores. Load also inflates CPU time, so the figures
compare the two runs with each other and not with CI, where the step took 29
CPU-minutes with one job on two idle cores.

==================== ================= ============== =========== =================
Run                  Proofs and checks CPU time       Wall time   Load average
==================== ================= ============== =========== =================
before, commit       29 of 29 passed   3,596 s        1,448 s     5 to 12
6ef39eb
after, commit        27 of 28 passed,  2,850 s, not   1,673 s     18 to 44
723ff9b              one timeout       comparable
==================== ================= ============== =========== =================

The run after the changes is not a valid measurement. ``field_place_frame``,
which did not change, ran into the 1,200 s limit at a load average of 30 to
44, where it had passed in 905 s in the run before, and the target failed.
``run_formal.py`` stops a proof that times out by killing its processes, so
the CPU time of its two solvers is not in the 2,850 s. Without that proof
(and without ``report_once``) the SymbiYosys proofs took 1,880 CPU-seconds
after the changes against 1,797 before, so the higher load alone added more
than the changes saved. Run alone on the same commit right after, at a load
average of 8 to 44, ``field_place_frame`` was proved in 1,196 s of wall time
and 1,782 CPU-seconds, 4 s inside the limit. The target must be measured
again on a quiet machine, ideally the CI machine itself.

The changes save where they apply: ``report_contain`` took 86 CPU-seconds in
the run after against 187 before, ``report_once`` (46 CPU-seconds before)
left CI, and the voter check took 79, 62 and 77 s of wall time for the three
sets against 141, 136 and 111 s. Its Python part went from about 15 to 10
CPU-seconds a set when run alone.

Most of the time goes to a few proofs. In the run before, SymbiYosys counted
1,484 CPU-seconds for ``field_place_frame`` (base case and induction step
side by side), 432 for ``cfg_check_fields``, 284 for ``payload_buffer``, 187
for ``report_contain``, 174 for ``payload_buffer_order`` and 164 for
``link_lock``. The voter check took about 80 CPU-seconds a set, most of it
Yosys's elaboration and JSON output.

Three changes were kept. ``report_once`` moved to ``make formal-slow``
because ``report_commit`` covers it (see "Upset report"), ``report_contain``
runs on Bitwuzla, and the voter check evaluates each distinct cell netlist
once. The voter check kept all three parameter sets at first, because each
set elaborates a different netlist (142, 134 and 146 ``mt_tmr_reg`` at the
defaults, small and large sets), so none of them repeats another. For
version 1.5 the small and large sets moved to ``make regress`` to save about
2 CPU-minutes of CI (59 CPU-seconds for the small set alone at a load of
about 40), since the same check of the same code at the defaults stays in
``make formal``. A fault that only the other sets elaborate is then found
before sign-off rather than in CI. The other
proofs that share a unit check different properties or widths (the three
``field_place`` proofs, for example, take the field shifter at the widths 12,
3 and 128 that the packer builds), so they stay in CI as well.

We also tried other engines on the largest proofs, each alone, and kept none
of them. ``field_place_frame`` on Yices had finished neither its base case
nor its induction step after 21 minutes, and on ABC's PDR was still at frame
7 after 21 minutes, where Bitwuzla had taken 15. With the packer's CRC
remainder cut to a free value, which takes the XOR trees out of the proof,
its base case took 14 minutes where it took 10 before, under more load. ``cfg_check_fields`` on PDR was at frame 3
after 15 minutes, and on Yices its base case and induction step had each
waited 6 minutes on one step, where Bitwuzla took 5 minutes in all.
``payload_buffer`` on ABC's bmc3 reached step 112 of 150 in 233 s, and on
Bitwuzla step 78 in 150 s, where Yices checks all 150 in 284 s.

Assumptions
~~~~~~~~~~~

The harnesses bring a few assumptions of their own. The first cycle is in
reset, and settings (LOCK_N, LOSS_N, the packing table, the buffer's mode and
P) are held from reset on, as a commit would hold them. The link lock harness
steps one crossing every four cycles (capture, qualify, decide, select),
because the unit does not depend on the spacing. It ties the generator's
inputs off and raises restart with every restart onto a new stream, as the
aligner does. LOCK_N is 1 to 7 and LOSS_N 2 to 7, as the configuration check
allows. The buffer harnesses space tokens
at least 13 cycles apart and hand each record over as the selector does, its
body (codes, map, count field and its own flag) and length from position 58
and its crossing number and error bits from 59, so that in the cycle the
buffer counts the map the header is still the last record's. They give each
record a length that matches its cell count and keep P between 69 and the
widest payload of the mode (119 bits for the stream, 121 for a whole record in modes 6 and 7, at MAX_LINKS 4). The
order harness also keeps each record's own truncation flag clear, because the
selector never sets it. The buffer's settings include AUTO_MAX_CELLS, which is
free but for the hold.

The lock proof compares the unit with a model in the harness, written from
the specification's "Qualifying offsets" and "Lock and loss" sections. The
model keeps the three captured words with their valid bits, qualifies every
offset and keeps one run counter per offset, stepped on every crossing,
locked or not, and a quiet count per link with the offset that led the last
quiet crossing, as the specification words the rule. At each lock decision it finds the
highest updated run with a plain scan over the 32 offsets, counts the offsets
that hold it and those with a run of 2 or more, so the unit's compare and pair
trees are checked against a different circuit. The unit's valid bits, run
counters, quiet count, lock flag, loss count and, while locked, lock offset
must equal the model's in every cycle. The unit keeps no leader offset but a
first bit, and the bit must equal "quiet count nonzero and the last leader's
run 1" in the model, which proves the unit's run test for the same leader
against the rule. A lock must follow three crossings led by the lock offset.
Three more assertions help the induction: after a quiet crossing its leader's
run is at least the quiet count, every other run is below the leader's and
below 2, and the model's record of calm crossings and leaders agrees with the
quiet count. The lock after three calm crossings
(``a_lock_after_calm``, where a crossing that is not counted is not calm),
the drop beside a rival run of 7 (``a_rival_drops_lock``), the runs, loss
count and quiet count cleared by a drop (``a_drop_clears_runs``), the quiet
count held at 0 during lock, the crossing that is not counted and the restart
onto a new stream also have assertions of their own, so that a failure names
the rule it broke. The concurrent twin in ``mt_formal_link_lock_checker``
includes the same model (``dv/checkers/mt_link_lock_model.svh``) and carries
the same assertions, and ``mt_link_aligner_checker`` checks the decision of
every link in the top-level, aligner and generator testbenches with its own
step of the runs from the qualify register.

On the RTL of commit b279488, with two jobs at a load average of 4 to 6,
``link_lock`` was proved by PDR in 563 s and ``link_lock_steady`` in 25 s.
Without the helper assertions on the runs the proof took 1,034 s. On the RTL
of commit 5cbb9fc, whose quiet count went on under another leader, the
proofs took 133 s (frame 34) and 37 s (frame 17), and on the leading-run rule
before it 113 s and 5 s.

The proof fails on edited copies of ``mt_link_lock`` made in the build folder.
The earliest lock now comes about 19 cycles from reset, so PDR finds a
counterexample within the 1,200 s limit only for the first two copies below. The
others were shown by a bounded check (``mode bmc``) of the whole harness, and
of a copy of the harness that keeps only the targeted assertion:

==================================== =========================== ==================== ========================
Edit                                 Whole harness               Target only          Concurrent twin in
                                                                                      tb_mt_link_aligner
==================================== =========================== ==================== ========================
no same-leader term (the rule of     PDR, quiet count against    leader history at    a_lock_same_leader,
commit 5cbb9fc)                      the model at 21, 94 s       21, bounded, 6 s     a_quiet_follows_model
quiet count read as 2, so one quiet  PDR, step 2, quiet count    a_lock_after_calm at a_lock_after_calm,
crossing locks                       against the model, 9 s      13, 5 s              a_quiet_follows_model
runs read as at most 5 while locked  bounded, runs against the   a_rival_drops_lock   a_rival_drops_lock
                                     model at 33, 87 s           at 45, 69 s
runs held at zero while locked       bounded, runs against the   a_rival_drops_lock   a_rival_drops_lock,
                                     model at 25, 25 s           at 45, 64 s          a_runs_follow_model
a drop keeps its runs                bounded, runs against the   a_drop_clears_runs   a_drop_clears_runs
                                     model at 29, 53 s           at 29, 28 s
==================================== =========================== ==================== ========================

With PDR the last three copies ran to the 1,200 s limit, which is no pass and
no failure, so only the bounded runs count for them.

In the steady-pattern proof every word that comes with a strobe is the same
free word, strobes may be missing at any crossing, and LOCK_N, LOSS_N, the
input link reset and the restart onto a new stream are free. The lock flag
must stay low from reset on. Its concurrent twin asserts that a searching
link does not lock on a crossing whose valid captured words are all equal.

One frame per crossing
~~~~~~~~~~~~~~~~~~~~~~

The strobe proofs take the whole block at MAX_LINKS 4 from its pins, with the
reset synchronizer, the time base and the packer's strobe output as they are.
The first cycle is in reset. After it rst_n, s_link_strobe and every other pin
are free, so the solver may drop, double or move strobes, relock the phase and
reset the block whenever it likes.

``strobe_ports`` states the property at the pins. The port checker
(``mt_formal_strobe_port_checker``, bound to ``mt_conc``) decides from rst_n
and s_link_strobe alone which crossings the time base must accept, as the
specification's "Time base" section describes it:

* the core is in reset from rst_n low until the second edge that samples it
  high, and a reset drops every frame in flight;
* the first strobe after reset locks the phase, and a crossing is accepted at
  every later phase 0, with or without a strobe;
* the phase relocks on the fourth of four slots in a row that had no strobe at
  phase 0 and one strobe, at the same phase q. In the fourth slot only the
  strobes before q can count, because the relock happens at q. A slot that
  begins at a lock or relock counts as one with a strobe at phase 0.

It then asserts that m_link_strobe is high exactly L cycles after each accepted
crossing and low at every other cycle. The proof reads the same checker with
``FORMAL`` defined, which turns its concurrent assertion into an immediate one
that Yosys reads, so the proof and the simulation check the same model. In
simulation the checker is bound in every top-level test, and the planted bug
``relock_after_two_slots`` (the time base relocking after two such slots
instead of four) must make it fire in the relock test.

PDR did not close the port property alone (it was still working on frame 79
after seven minutes), so the harness adds helper invariants that tie the
checker's state to the time base's. They are proved together with the port
property: the checker's reset is the core reset, its history of accepted
crossings is the token line's valid bits, and its lock flag, phase, strobe
counts of the open slot and run of lone strobes equal the time base's. The
counts are compared at phases 1 to 12 only, because the time base closes a slot
at phase 12 and the checker at the next phase 0. The helpers name internal
nets, but the claim is the checker's assertion, which names pins only. With
the relock bug planted in a copy of the RTL the proof fails, and a BMC run of
the checker's assertion without the helpers finds the trace at 107 cycles.

``strobe_tokens`` proves the same timing against the time base's own token
start (tok_valid[0]), which is the smaller proof of the path from the time
base to the pins.

Before both proofs, the nets from the aligner and the configuration unit into
the time base (``link_deliver``, ``link_tag``, ``link_error``,
``cfg_tag_offset`` and ``commit_fire``) are cut to free inputs. They feed the
tag check, the error flags and the commit bits of the token line, never its
valid bits, and a free input takes every value the real unit could drive, so
the cut can only add behaviour and a proof with it holds without it. The keep
attributes of the hardened copies are then cleared in the proof's own netlist,
so that Yosys drops everything outside the strobe's cone. The packer drives
m_link_strobe from position L of the token line, so the units between the time
base and the pins (aligner, datapath, buffer and the frame itself) fall out,
which leaves about 110 cells to prove in strobe_tokens and 220 in
strobe_ports.

Fields of a frame
~~~~~~~~~~~~~~~~~

Three proofs together show that a data frame carries every enabled field at
its own bits, with no two fields on one bit and no bit lost.
``cfg_check_fields`` shows that a table the check passes keeps the fields apart
and inside the enabled links, and that the check reports exactly the settings
and payload rules of the Packing table check section, for all eight mode codes.
``field_place_frame`` takes the packer at MAX_LINKS 4 under those conditions
and reads every enabled field back from the frame. ``payload_buffer_whole``
shows what the buffer hands the packer in modes 6 and 7.

The table check's harness writes the rules out per mode code and compares
every bit of CHECK_STATUS with them, two cycles after the settings, which are
held from reset on. Copies of the check with LOCK_N 1 refused, AUTO_MAX_CELLS
48 refused, a record of exactly P bits refused, or the error flags field not
required in modes 6 and 7 each failed at step 4.

The frame CRC field is 16 bits wide in both the overlap and the link rule, and
bit 5 must be set exactly when the field is enabled at a start that is not a
multiple of 16. The overlap rule is written as two ranges that meet. Written
with the harness's bit maps of 1,024 bits, the same equality had not finished
the base case's sixth step after 16 minutes, so the maps are only asserted
for a table that passes, as before. Copies of the check that took the CRC
start on multiples of 8, gave the CRC field a width of 8 in the overlap test,
or left it out of the link test each failed at step 4 too.

The frame harness holds the table from reset on and assumes what the check
guarantees: LATENT_WIDTH, BC_N and OUT_LINKS in range, the payload field
enabled and the mode's payload no wider than P, no two enabled fields on one
bit, every enabled field inside the enabled links and an enabled CRC field on
a multiple of 16. The crossing's values at
position 58 and the buffer's payload, record pointer, truncation flag, choice
and cut flag at position 60 are free, except that the buffer's payload is zero
from bit P up, which the buffer's own proofs show. For every data frame the
harness expects the header, the crossing tag, the module sum's code worked out
by the rule of the Energy codes section, the link, zero-sum and strobe error
flags, and:

============================ ========== ============== ==================== ============================
Frame                        Mode field Record pointer Truncation flag      Payload
============================ ========== ============== ==================== ============================
modes 0 to 5                 MODE       the buffer's   the buffer's         the mode's payload, from the
                                        in mode 1,                          buffer in mode 1
                                        else 0x1FF
mode 6 or 7, record chosen   6          0              the buffer's, or the the buffer's
                                                       record's cut flag
mode 6 or 7, latents         0 or 5     0x1FF          the buffer's         the latents at LATENT_WIDTH
============================ ========== ============== ==================== ============================

Training frames are not checked. The proof is k-induction over 8 steps, one
more than a token takes from position 58 to the frame, so its base case
holds a whole frame. We planted four faults in copies of the packer: code 0 in
the mode field of a mode 7 latents frame, a record frame's pointer left at
0x1FF, the cut flag taken in mode 6 or 7 without the choice, and a record
frame's payload taken from the latents. The proof failed at step 7 on each.
With the CRC field among the fields the CRC trees are in the proof's netlist,
and the proof took 543 s where it took 466 s before. The CRC field's own
value is the subject of the next section.

``payload_buffer_whole`` runs the buffer harness with the record's length,
its count and the choice's cell count free, so a length or count upset in the
selector is covered too. It proves that in modes 6 and 7 each frame's payload
is its own crossing's record, with zeros from its length up, when the count
and the length agree and the length is at most P, and otherwise the record's
crossing number, link and strobe error bits with count 0, an empty map, its own
truncation bit set and zeros above. The cut flag follows the same test, the
queue stays empty and no frame is flagged. In every mode the choice is set
exactly when the mode is 6 or 7 and the cell count is at most AUTO_MAX_CELLS,
and it is clear from reset to the first frame. Tokens enter this harness at
position 0, so the base case runs 64 steps to hold a first frame. With the test
of the length against P removed, the length mask one bit longer, the choice
taken in every mode, or the choice's reset value set to 1, the proof failed at
step 62 (step 2 for the last).

On the RTL that registers the map count at position 58, with the record's
header a cycle behind its body, the proof took 376 s where it had taken 19 s.
The base case passed in 58 s and the induction took the rest. It was not run
with the old record timing on the new RTL, so the share of each change is not
known. The occupancy bound ``payload_buffer`` took 468 s (159 s before) on the
same RTL. This proof is also the one that checks the registered map count
against the map, because the order harness takes that count from the buffer.

Frame CRC
~~~~~~~~~

The claim is that the CRC field of every data frame equals the CRC of the
frame as it leaves, with the field's bits taken as 0, as the interface
specification defines it ("Frame CRC"). We first wrote that claim directly.
With ``CHECK_CRC`` set, the frame harness runs the CRC-16 bit by bit over
frame bits 32 OUT_LINKS - 1 down to 0 of m_link_data, with the polynomial
and initial value written as numbers rather than taken from the defines,
and compares the field with it. At MAX_LINKS 4 this did not close. Bitwuzla's
base case checked steps 0 to 6 in 3 s and had not finished step 7, the first
frame, after 20 minutes, and the induction step was stuck as long, so we
stopped it. The hard part is a parity problem for the SAT solver, the serial
CRC against the packer's flat XOR trees. The two alone, a free 128-bit
message into ``mt_crc_tree`` against the bitwise CRC, were still undecided by
ABC's PDR after 10 minutes.

We therefore prove the claim in two parts, which both close:

1. ``crc_tree`` shows that ``mt_crc_tree`` at MAX_LINKS 14 gives the bitwise
   CRC of every message with at most one bit set, at every OUT_LINKS from 1
   to 14. Both sides are affine in the message bits over GF(2): the CRC by
   its definition, and the trees because each remainder bit is the XOR of the
   message under a fixed mask and of a constant picked by OUT_LINKS, which is
   all the file does. Two affine maps that agree on the zero message and on
   every single-bit message agree on every message. A bit's taps depend only
   on its position and the constants only on OUT_LINKS, so the trees of a
   smaller build are part of those of 14 links. Copies with the constant of
   OUT_LINKS - 1, or with the polynomial 0x8005 in the defines, failed.
2. ``field_crc_frame`` (the frame harness with ``CHECK_CRC`` and
   ``CRC_BY_TREE``) compares the field with the remainder of the harness's
   own ``mt_crc_tree`` over the frame as it leaves, with the field's bits and
   the links from OUT_LINKS up cleared by the harness. That covers all the
   packer adds around its trees: the message mask, the half word, the
   OUT_LINKS it gives the trees and the OR into the output register. The base
   case took 6 minutes and the induction step 16. A copy of the packer whose
   message keeps the links from OUT_LINKS up failed at step 7 in 12 s.

Together they prove the claim at MAX_LINKS 4 for every table the check
passes. ``crc_tree`` runs in ``make formal``. ``field_crc_frame`` takes too
long for CI, so ``make formal-slow`` runs it, with a timeout of
``FORMAL_SLOW_TIMEOUT`` (3,600 s) and the other rules of ``make formal``.
Training frames carry no CRC and are not checked here. The concurrent twin
is ``a_crc_field`` of ``mt_packer_checker``, which works out the CRC of every
data frame bit by bit in ``tb_mt_packer`` and every top-level test, and
``a_training_words`` of the same checker covers the training frames.

Upset report
~~~~~~~~~~~~

The report field has two claims to meet: every mismatch cycle shows in
exactly one data frame, and a pulse on the report changes nothing else in any
frame. Three proofs take the packer at MAX_LINKS 4 with ``upset_report`` as a
free input. They keep the frame harness's assumptions (a table held from
reset that the check passes, with the report field's width of 4 in the overlap
and link rules, tokens entering at position 58 at least one slot apart, and
free crossing values and buffer outputs). ``pack_train`` and TRAIN_COUNT are
free too, so training runs start and restart anywhere, and rst_n is free after
the first cycle.

``report_window`` keeps its own copy of the window as the specification
defines it: the regions that pulsed since the previous data frame took its
values at position 60, or since reset. A pulse in the cycle of a take belongs
to the next window. At every strobe the four report bits of a data frame must
equal the window that it took, and those of a training frame the training
word's bits there. Because ``upset_report`` is free, this covers both
directions: no report bit appears without a pulse in the window, and no pulse
is lost, across training runs included. The report field's enable is free in
this proof (held from reset like the rest of the table), and the frames are
checked where it is set.

``report_once`` lets the solver pick one region and one cycle t0 out of reset
in which that region pulses, and no other cycle in which it does. The other
three regions stay free. The first data frame whose position 60 comes after
t0 owns the pulse. The harness asserts that this frame carries the bit and
that every other data frame has it clear, and it counts the data frames that
carry it, which must never pass one. With the time base's tokens one slot
apart, the owner leaves at most 13 cycles after t0 plus one slot for each
training frame in between.

Both proofs are k-induction over 8 steps. Two helper invariants let the step
close: the token line holds at most one token between 58 and 64, at the
position that the harness's slot count gives, and ``report_acc_reg``, the
accumulator named in the packer's port contract, equals the harness's window.
``report_once`` adds that the pulse is pending in at most one place (the
accumulator or a data frame in flight) and only while no frame has carried it.
With the field disabled, the accumulator invariant still shows that every
data frame takes and clears its window. We planted six faults in copies of
the packer. Training frames taking the report, the take at position 61, an
accumulator that a take does not clear, and the report bits rotated in the
field each made ``report_once`` fail. The live ``upset_report`` ORed into the
field value, and a take only with the field enabled, made ``report_window``
fail.

``report_commit`` runs ``report_once`` with the harness's ``COMMITS`` set. The
pack table, the report's enable and start included, may change to any table
the check passes in a cycle with a token at position 58 (where a commit's pack
group takes effect) or after a reset cycle, and the report field's enable is
free. A pulse then has exactly one outcome: pending, carried by its owner if
the owner's table enables the field, dropped if it does not, or cleared by a
reset before the owner leaves. No later data frame carries a dropped pulse.
It was proved in 18 s with one job. A copy of the packer that takes only with
the field enabled failed at step 6, and assertions that nothing is dropped or
that a dropped pulse is carried later failed in bounded runs.

Every trace of ``report_once`` is also a trace of ``report_commit``, because a
table held from reset with the report field enabled is one of the tables that
``report_commit`` allows, and ``report_commit`` checks every assertion of
``report_once`` and its own outcome count on top. ``report_once`` therefore
tests nothing that ``report_commit`` does not, and it runs in
``make formal-slow`` rather than in CI. It still passes there (53 s with one
job on the loaded machine).

``report_contain`` is a miter of two packers that share every input but
``upset_report``. Like the other packer harnesses it takes the table and the
mode settings that the packer reads (MODE, LATENT_WIDTH, BC_N, OUT_LINKS,
TRAIN_COUNT, the header, idle and training words, every field's start and
enable, and P) as free inputs, held from the first cycle, so the proof covers
every table the check passes and not only the reset table. The assumptions
are the rules of "Packing table check" that concern the frame: the ranges,
the enabled payload field with W at most P, the overlap and link rules with
the report's width of 4, and the CRC field on a multiple of 16. The rules on
the pointer, mode and flags fields, the threshold-sum minimum of P and
AUTO_MAX_CELLS are left out, so the proof covers a few tables that the check
refuses as well. To see that the table is really free, we ran a bounded copy
of the miter with one more assertion, which fails only when the frame has
both the CRC and report fields, 3 links, mode 2 and BC_N 5 in the cycle of a
flip. It failed at step 1. That of the second is the first's, which is free, with one
region bit flipped in one cycle out of reset. In every cycle the two
``m_link_data`` may differ only in that region's report bit, with the CRC half
word of a data frame left out. They differ exactly in the data frame that took
the flipped bit, if its report field is enabled, so in one data frame at most
and in none with the field disabled. ``m_link_strobe``, ``frame_training``,
``upset`` and the four flag pulses of ``frame_event`` must be equal. After
flattening, Yosys merges the registers of the two packers that load the same
values (``opt -share_all``). That gives both packers the same power-up state,
as one chip run with and without the flip, which is the claim. Without the
merge, yices had not finished the base case after 15 minutes and ABC's PDR
was still at frame 8 after 5 minutes. The hardened copies keep their
``keep`` attribute and are not merged, so the training count, the training
flag of the frame in flight and the accumulators' difference are helper
invariants. Copies of the packer that XOR accumulator bit 0 into the header,
or place the report with the field disabled, failed at step 7. A copy that
XORs the accumulator into the flag pulses ended undecided, because the pulses
come four cycles after the strobe, past the base case, and its induction step
failed. ``run_formal.py`` counts that as a failure. The proof runs on
Bitwuzla, which took 95 CPU-seconds where Yices, its earlier engine, took 187
on the same loaded machine. The copy that
XORs accumulator bit 0 into the header fails at step 7 on Bitwuzla too.

Together with the voter check and the frame CRC proofs, these cover the rule of
"Radiation hardening" that a flip changes only its region's report bit, the
frame CRC and the upset counters:

================================= ==============================================
Part of the rule                  Shown by
================================= ==============================================
the mismatch reaches its region's ``voter_readers``: only OR gates between each
bit of ``upset_report`` in cycle  mismatch and its own region's bit of
t + 2, and no other bit           ``u_region_upset``, stage 2 taking stage 1 as
                                  it is, both loading every cycle
the bit is in exactly the data    ``report_once``, ``report_window``
frames whose windows hold the
mismatch
no other frame bit changes        ``report_contain``, outside the CRC field of
                                  data frames
the CRC field of each frame is    ``field_crc_frame`` (``make formal-slow``),
the CRC of that frame             whose harness also has ``upset_report`` free,
                                  with ``crc_tree``
the self-check counts neither     follows from the row above, because its trees
frame                             are ``mt_crc_tree`` too; not proved on its own
================================= ==============================================

``voter_readers`` also checks that ``upset_report`` reaches nothing in the
block but the packer's accumulator, through any logic. The concurrent
twins are ``a_report_field``, ``a_report_training`` and ``a_report_reset`` of
``mt_packer_checker``, in ``tb_mt_packer`` and every top-level test.

``report_stages`` shows the rule's first row in sequence on ``mt_cfg_rad`` at
its defaults: bit r of ``upset_report`` in cycle t + 2 is the OR of region r's
mismatch signals in cycle t when rst_n was high in t and t + 1, and 0
otherwise. ``upset_control`` is free, and so are the mismatch ORs of the
sub-units (register bank, active copies, I2C target, table check, commit
machine and both counter banks), which the sby file cuts at their outputs.
That every cell's mismatch reaches those outputs through OR gates alone is
``voter_readers``'s part. The unit's five voted registers, the two stages
among them, are not cut, and their mismatch outputs count in region 3.
``flip_report_stages`` runs the same harness, with its one instance of
``mt_cfg_rad``, on a copy of the unit that ``run_formal.py`` writes under the
same name. In the copy the five registers are ``mt_tmr_reg_flip`` and take
fault wires, which the sby file cuts to free values, and the harness allows
one copy bit flipped once per run. The flip is a mismatch of its own register
in the next cycle only, and the report property still holds, so it reaches
bit 3 two cycles later and no other bit. Both are k-induction over 4 steps
and took about 20 s each, mostly the elaboration of the unit. Asserting t + 1
or t + 3 instead failed at steps 2 and 3, and so did copies whose stage 2
takes the region bits a stage early, that swap regions 1 and 2, or that leave
one configuration flag out of bit 0. A copy that leaves the region stage's
mismatch out of ``upset`` passed ``report_stages`` and failed
``flip_report_stages``, which also failed with two flips in one cycle
allowed. We ran these three checks again after the harness went from two
instances to one: the region stage left out of ``upset`` passed
``report_stages`` and failed ``flip_report_stages`` at step 3, two flips in a
cycle failed it at step 1, and t + 1 failed ``report_stages`` at step 2.

Frame counters
~~~~~~~~~~~~~~

``frame_counters`` takes ``mt_event_counters`` as the configuration unit
builds it for the frame counters, five counters of 16 bits. In every cycle
the harness compares each count with the rule applied to the count and inputs
of the cycle before: 0 after a reset or a clear, whatever the event, 65,535
after 65,535, one more after an event and the same otherwise. The proof is
ABC's PDR, so it covers the count at 65,535 without a trace of that length,
and it took 6 s. A copy that applies the event before the clear failed at
step 2. A copy that wraps instead of saturating needs 65,536 events to show
it, and PDR had not found that trace after 10 minutes. At a width of 4 the
same copy failed at step 17.

Its twin, ``mt_formal_event_counters_checker``, is bound to
``mt_event_counters`` in ``tb_mt_event_counters``, ``tb_mt_cfg_rad`` and
``tb_mt_cfg_rad_modes``, so it also checks the 8-bit event counters there.
With the wrapping copy, ``tb_mt_event_counters`` failed on it at the first
saturation.

Order in the payload buffer
~~~~~~~~~~~~~~~~~~~~~~~~~~~

``payload_buffer_order`` keeps its own queue of the record stream as the
specification describes it: the queue length O, and the RAM positions of the
next bit to leave and the next bit to arrive. Frame n takes min(O, P) bits, or
none and empties the queue on a discard, an output link reset or a training
frame, and record n then goes in behind, cut to its free space
BUF_DEPTH x P - O'. At the frame of each token the harness checks the buffer's
share, occupancy and read and write positions against this queue, that a cut
record keeps exactly the cells that fit, and that every cut and every discarded
bit raises the frame's truncation flag.

The map is free, so the map count can disagree with the count field, as after
an upset in the selector. The harness expects the record to keep the smaller
of the map count and the count field, or fewer cells where its room holds
fewer, and a record whose map count disagrees to be flagged even when it fits.
For example, a record with count 2 and three map bits set keeps 2 cells and
raises both flags. The map count is the one the buffer registers at position
58, while the record's body holds. With the map counted again in the harness
by ``$countones``, both proofs stayed on step 15, the first cut, for about five
minutes and were stopped (the whole bound of ``payload_buffer_order`` had taken
101 s on the RTL before the map count moved). The count itself is therefore
left to ``payload_buffer_whole``, where a map count that disagrees with any
count field must give a header-only record. With the register's count taken,
``payload_buffer_order`` passed its 30 cycles in 243 s and
``payload_buffer_order_queue`` was proved in 51 s.

The solver also picks one record and one bit of it. When the record goes in,
the harness notes where the bit lands in the stream and what it must hold: the
record's own bit, or for a cut record the cut count and the set truncation
flag. In the frame whose share covers that place, the payload must hold the
bit at its offset from the start of the share, and every payload bit above the
share must be zero. The record is followed only while some of its bits are
queued. Once it has left or been discarded the solver may pick another, and
its old place is no longer checked, because stream positions repeat every 512
bits and a later record can land on it. Because the record and the bit are free, this covers every
bit of every record, and a bit that arrived early, late, twice or from
another record would break it for some choice. The address map is left out of
the chosen bits, because its cut is decided by a prefix count that the solver
could not close. Its bits are checked in simulation (below).

Tokens enter the harness's token line at position 47, because the buffer reads
no earlier position, which saves 47 cycles of depth. Even so the proof only
reaches 30 cycles, which holds the first two frames after reset: an empty one,
and the first that takes bits of a record (straight from the append path,
before any of them is read back from the RAM). A bound that fills the buffer
and wraps the RAM rows from reset at every P of the harness would need about
10 tokens (the queue of 4 x 69 bits fills from the first two records, the 512
bits of RAM wrap after about six, and the record that wraps needs up to four
frames to leave), that is about 150 cycles, and at this depth a single step
took minutes.

The harness measures the distance from the read position to the chosen bit,
and to the end of the chosen record, modulo the 512 bits of the RAM. It once
took these differences at the 11 bits of the occupancy, where a bit past the
RAM's end came out near 2,000, so it was never checked and its record was
never let go. It also checks the chosen bit only while the read position has
not passed it, because once it has, the bit's place modulo 512 can fall inside
a later record. No run reached the end of the RAM before these fixes, so the
results above are unchanged by them.

``payload_buffer_order_queue`` proves the bookkeeping half of the same harness
without a bound: every check above except the two on payload bits, by
k-induction over 16 steps. That is more than one slot, so every induction
trace holds a whole pass of a token through the buffer. Helper invariants,
proved with the rest, make it inductive:

* occupancy and the write position equal the queue's length and write
  position in every cycle, and the read position equals the queue's except in
  the frame's own cycle, because the buffer moves it one cycle earlier;
* the write position less the read position, modulo 512, is the queue length,
  and the queue never holds more than BUF_DEPTH x P bits;
* from position 59 to 60 the decision registers hold the frame's take, the
  bits it keeps, and whether it runs normally and appends;
* a flag owed to the next frame waits in ``pending_trunc``, and in the frame
  flag once that frame's decision is taken;
* a followed record has bits left in the queue.

With the cut test of the buffer changed from ``>`` to ``>=`` in a copy of the
RTL, the proof fails at step 15.

The bit order itself is still proved only to a bound. We ran the harness
without a bound with ABC's PDR. While the harness still followed a record
after it had left, PDR returned a 93-cycle trace in which a discarded record
was checked again after the stream wrapped. With that corrected, PDR ran 24
minutes without an answer, and a bound of 120 cycles with ABC's BMC reached 40
cycles in 17 minutes and no further in the next 7. Both stall on the same
thing. The chosen bit's place goes through symbolic shifts in the append path,
the RAM rows and the fetch funnel, and the solver has to work out again at
every frame how they line up. An induction over the bit would need a helper
invariant for each place the bit can be in (cut record, append rows, tail row
or RAM row, fetch window), tied to the queue and to the position of every
token in flight.

We tried that induction once more, over 16 steps, on the same harness with the
bookkeeping helpers above and helpers for where the chosen bit sits: in the
cut record from its cut until its merge, in the row buffer while its row waits
to be written, in the tail register while it lies between the start of the
tail row and the end of the merged stream, and in its RAM row otherwise. The
tail register's row, the append position, the chosen record's bounds and the
spacing of the token line were tied to the queue as well. Each failed step
took half a minute to seven minutes and showed a state that no invariant yet
excluded, for example tokens closer than one slot, a record overlapping the
one after it, or a head row that shares its RAM row with the tail row. Ten rounds ended
that way. The eleventh, with all of those excluded, had not finished its
induction step after 11 minutes and was stopped, so the bit order stays
bounded.
Those helpers are not in the harness, because no proof uses them.

``payload_buffer_order_wrap`` is the same harness with ``FREE_START`` set. It
starts from an empty queue at a free stream position instead of from reset. In
the first cycle one token sits at position 59 with its frame decided on the
empty queue, and assumptions set the buffer's occupancy, read and write
positions and decision registers (take, keep, free space, normal, append and
the owed flag) to match the harness's queue, and its registered map count to
match the first record's map, as the invariants of
``payload_buffer_order_queue`` tie them. The RAM rows, the tail row and the
fetch and append registers start with any value, and reset is free in every
cycle. Tokens then come exactly one slot apart. In 29 cycles the first record
enters the queue, cut to 4 x P bits where it is longer, the second frame takes
P of them straight from the append path, and the third frame reads the next
ones back from the RAM rows and the tail row, across the RAM's end when the
start lies near it. P is free as in the other buffer harnesses, and the
assertions are those of ``payload_buffer_order``. A cover task runs first and
must reach a checked bit of the first record that lies past the RAM's end, in
the third frame, which shows that the start state is not empty. It does so at
step 28 in a few seconds.

``make formal-long`` runs the cover and then the bound, with a timeout of
``FORMAL_LONG_TIMEOUT`` (4 hours), and writes the result line (passed, failed
or undecided, the last step checked and the time) to
``build/formal-long/result.txt``. A timeout or an undecided run fails the
target. ``FORMAL_LONG_RTL`` points it at another RTL folder and
``FORMAL_LONG_ENGINE`` replaces the engine of the bound.

The engine was chosen by short runs of four minutes each, two at a time on
the shared machine at a load average of 25 to 35 on 8 cores, so the times are
rough. Every engine checked steps 0 to 14 in under a minute. Steps 15 and 16
hold the second frame's checks and step 28 the third frame's.

===================== ================ ============ ======= =======
Engine                Steps checked in Steps 0 to   Step 15 Step 16
                      four minutes     27 done at
===================== ================ ============ ======= =======
abc bmc3              0 to 27          103 s        50 s    39 s
abc bmc3 -c (CaDiCaL) 0 to 22                       97 s    33 s
smtbmc yices          0 to 27          139 s        47 s    37 s
smtbmc bitwuzla       0 to 27          196 s        11 s    37 s
smtbmc boolector      0 to 19                       40 s    107 s
btor btormc           0 to 15                       30 s    over 135 s
===================== ================ ============ ======= =======

No engine finished step 28 in its four minutes. Bitwuzla took step 15, the
other step with a payload check, in a quarter of the time of the others, so
the sby file uses smtbmc with Bitwuzla. ABC's bmc3 reached step 28 first and
was run beside it.

The bound has not finished. On the RTL of commit 3e321c8 Bitwuzla checked
steps 0 to 27 in 3 minutes and had not finished step 28 after 83 minutes.
ABC's bmc3 beside it checked steps 0 to 27 in 2.6 minutes and was stopped
after 74 minutes on step 28. On the RTL of commit df51db3, where the buffer
takes the smaller of the record's count and its length's cells, Bitwuzla
checked steps 0 to 27 in 4.1 minutes and had not finished step 28 after about
85 minutes. On the RTL of commit de0319b (with the voted write row)
``make formal-long`` checked steps 0 to 27 and had not finished step 28 after
about 95 minutes. The 3e321c8 run was stopped once the RTL had moved on, and
the other two were stopped with the session that ran them, all short of the
4-hour limit, so the bound is undecided at its last step. The load average
was 10 to 40 on 8 cores throughout. An earlier version of this bound, whose
harness was not kept, was stopped after 11 minutes on its 28th step. The
order of full and wrapped queues is therefore checked by the concurrent twin
in the unit tests, not proved. Even a pass would cover only queues that start
empty, with tokens exactly one slot apart.

Rows of the payload buffer's RAM
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

At the defaults the buffer's RAM has 78 rows behind a 7-bit address, so 50
addresses lie past the last row. A read there gives X in simulation and any
value in a netlist, and a write there could reach a real row in a netlist that
decodes the address only partly. The rows come from the triplicated head, tail
and append rows and from two unprotected copies, the fetch's read row and the
write row, which are loaded from them every slot and stepped one row a cycle.
A read issued while the queue is empty starts at the head row like any other,
so it needs no case of its own. The copies were where a row could leave the
range: they had no reset, and their one-row step wrapped only from the last
row, so a power-up value or an upset past the end stayed there for the rest
of the fetch.

The copies are now cleared by reset and step to row 0 from the last row or
from any value past it, so a flipped copy is back in range at its next step.
The multi-row steps of the head and tail rows wrap with one subtraction, which
is enough because a step is at most eight rows (P = 511 from the last bit of a
row) and every build has at least eight rows. The buffer stops elaboration
otherwise. The wrapper's flop array takes no read or write past its last row,
so a read there leaves m_rd_data as it was and a write is dropped. Each row
compare is an ``if`` of its own right around the index, where the synthesis
lint can see that the index stays inside the array, and ``make elab`` no
longer warns. The macro has all 128 rows, so there a stray row only reaches a
row the buffer never uses.

``payload_buffer_rows`` proves at MAX_LINKS 5 and BUF_DEPTH 4, where the RAM
has 10 rows behind a 4-bit address, that the head, tail and append rows and
both copies stay below 10 in every cycle after the first, reset included. P is
any value from 69 to the widest payload (151 bits), and records, discards,
output link resets and training frames are free, under the assumptions of the
other buffer harnesses. The proof is ABC's PDR, so it has no depth and covers
every wrap of every reachable state. The harness refuses sizes whose row count
fills the address. To see that the proof can fail, we ran it on a copy of the
buffer whose one-row step goes on past the last row, and it gave a
counterexample at step 83. The same five rows and both RAM addresses are
concurrent assertions in mt_payload_buffer_checker and mt_ram_1r1w_checker,
so every unit and top-level test checks them at its own size (78 rows at the
defaults, 8 at MAX_LINKS 4 and BUF_DEPTH 4, 112 at MAX_LINKS 14 and
BUF_DEPTH 16). With the same planted copy, ``tb_mt_payload_buffer`` failed on
``a_read_row_in_rows``, ``a_write_row_in_rows`` and both address assertions
of the wrapper, from the first read of row 78 on.

Pattern generator and snapshot
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``snapshot_stop`` keeps its own copy of the run as the interface
specification's "Snapshot buffer" section describes it. The copy holds the
armed, triggered and done flags, a pending manual trigger, the entry being
written, the ring pointer, SNAPSHOT_VALID, the trigger entry and the number of
entries written after it. In each cycle the harness first settles the entry
whose last row is due and then applies arm, trigger and stop in that order,
with a refused arm changing nothing. It expects a row at the ring pointer in
every row cycle of an entry that began while armed, and asserts that the
memory's write port takes exactly those rows at those addresses, so it takes
none once the run is done or stopped. SNAPSHOT_STATUS bits 0 to 2, the trigger
entry, SNAPSHOT_NEXT and SNAPSHOT_VALID (with the cut of a full ring) must
match the copy in every cycle. The verdict of the trigger kinds on each entry
is read from the unit's own register (``hit_reg``), because the kinds
themselves are checked by the unit's checker and the top-level cases. Every
setting, kind and input the kinds read is free, and so are arm, trigger, stop
and reset in every cycle. Tokens start at least 13 cycles apart, and the frame
strobe keeps the same spacing but is free of the tokens, which only adds
behaviour. The window's read data is left open, so the memory array drops out
of the netlist and only its write port is checked.

Without help, ABC's PDR proved the first version of the harness in 478 s. We
added helper invariants, proved with the rest, and k-induction now closes at 4
steps in 2 s. They say that the voted copies agree, that the unit's pending
flag, entry flag, source, POST and count of entries still to write are the
harness's, that its frame age is the harness's count since the strobe, and
that an open entry lies between its first and last row. A copy whose count
ends the run one entry after POST (``post_left`` compared with 0 instead of 1)
failed the induction step at once, and a bounded run of 40 steps found the
trace from reset at step 22. In that trace the arm has POST 1, and the unit is
still armed after the entry that follows the trigger entry.

``prediction_check`` keeps its own record of the last two slots. For each slot
it holds the number the entry was staged for ((m + 2) mod 3564, from the
number the token took at its capture, 0 on a crossing reset) and whether
PATTERN_SOURCE was nonzero at the slot's entry position. That is position 2,
the first cycle after the pattern group is copied in cycle 1. The record also
holds whether any slot has staged since reset. At the capture of crossing n,
the word takes W(n) from the slot two tokens back and W(n + 1) from the last
slot, the latter only when PATTERN_SLIP is not 0. The harness asserts that
gen_predict_fail is set exactly when one of those entries was staged for
another number, in a slot that did not own the memory, or not at all. It
also asserts that gen_fail_high is set for a wrong W(n), gen_fail_low for a
wrong W(n + 1) and never at slip 0, and that the two together are the parity
and prediction flags. The memory's read data is cut to a free value, so every
word and parity bit is possible and only the prediction logic is proved.
Crossing numbers are 0 to 3563 and otherwise free, so crossing resets, early
relocks and the wrap all occur. The settings, copy and window ports are free.
The flags are checked at the generator's ports. The aligner keeps them only
for a link that selects the generator and a capture with a strobe, and that
step is not part of this proof.

The helper invariants say that the voted copies agree and that the unit's
token number, target numbers, staged-for numbers and valid bits follow the
record, with entry A holding entry B's number from the capture to the entry
position. k-induction closes at 4 steps in 2 s. A copy whose check ignores
entries staged in a slot that did not own the memory (``valid_a & ~a_on_time``
instead of ``~valid_a | ~a_on_time``, and the same for B) failed at step 1,
the first capture after reset, whose entries no slot has staged.

Cover runs of both harnesses, made by hand and not kept in the tree, show that
the assumptions leave the interesting traces open. An output run ended after
POST 2 entries at step 39, and an on-time capture at a nonzero slip with no
flag came at step 27. Neither proof has a concurrent twin. In simulation the
snapshot checker's ``a_post_bound`` and ``a_post_done`` state the stop rule,
and the model checks the flagged crossings through the frames and
GEN_ERROR_COUNT.

With both proofs in the list, ``make formal FORMAL_JOBS=2`` on commit ecccbb4
passed 29 of 30 proofs and checks in 1,988 s of wall time and 2,132
CPU-seconds, on the 8-core machine at a load average of 36 to 54 from other
work. The two new proofs took 3 s and 2 s of it. ``field_place_frame``, which
did not change, ran into its 1,200 s limit, as in the run described under
"Processor time", and the target failed.

Single flips in every instance
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

For the single-flip proofs, ``run_formal.py`` writes copies of
``mt_tmr_reg``, ``mt_dice_bit`` and ``mt_reset_sync`` into the build folder
with one fault input per copy flop XORed into the value the flop loads (the
reset value included for the two voted registers). Each edit must match
exactly once, or the run stops. The harness runs the flipped copy beside an
untouched one with the same inputs, allows one flip in one flop once per run,
and checks that the two voted outputs never differ. The reset synchronizer's
flops are held clear while rst_n is low, so only flips after release are
modelled. The product RTL has no port, parameter or define for this.

These proofs hold for any inputs of the cell, so they carry over to every
instance in the block on three conditions, which together cover the claim of
the requirements:

1. Every protected bit is one of these cells. The configuration bank holds
   every bit in an ``mt_dice_bit``, and all triplicated control state sits in
   ``mt_tmr_reg`` and ``mt_reset_sync`` instances. ``make synth`` counts
   the first two in the netlist (5,979 and 182 instances at the default
   parameters on commit b279488, 25,587 copy flops, three per RTL bit), and
   ``make pnr`` counts them again in the routed netlist of each unit (on
   commit 176308d, 84 ``mt_tmr_reg`` and 3,996 copy flops in the aligner's,
   25,587 in all). The block has one
   reset synchronizer, and the upset campaign flips each of those flops.
2. Nothing outside a cell reads its copies. The cells keep their hierarchy, so
   a reader elsewhere could only use the ports, and ``voter_readers`` checks on
   the elaborated block that every copy flop is read only by its own voter and
   mismatch gates, that the synchronizer's first flops feed only their own
   chain, that the cell has no outputs but the voted one and ``mismatch``, and
   that the voted output is the bitwise majority of the three copies.
3. The voted output is the only one that carries data. ``mismatch`` does change
   under a flip, by design, and only feeds the upset counters
   (UPSET_CONFIG_COUNT and UPSET_CONTROL_COUNT) and the upset report of the
   cell's own region, which the specification expects to show each corrected
   flip.

Given these, a flip in any instance leaves the voted output as it would have
been, so the rest of the block sees the same values cycle by cycle, except for
the counters and the report. What the report then changes in the frames is
the subject of "Upset report" above.

``voter_readers`` checks conditions 2 and 3 at the three parameter sets of
``make lint`` (defaults, MAX_LINKS 4 with ACC_W 14 and BUF_DEPTH 4, and
MAX_LINKS 14 with ACC_W 24 and BUF_DEPTH 16), ``make formal`` at the
defaults and ``make regress`` at the other two. For each set Yosys elaborates
the block and flattens everything but the voted cells, which keep their
hierarchy. Condition 2 is checked inside each cell. There the script also
evaluates the cell's gates: ``mismatch`` must be high exactly when the three
copies of a bit disagree. The reset synchronizer's six settle flops are in its
cell table: each first stage loads the voted release and feeds only its own
second stage and the mismatch gates, and each second stage feeds only the
mismatch gates. Its ``mismatch`` is checked over all 4,096 values of the three
chain outputs and the six settle flops: the chains' disagreement counts only
while at least two second stages are high, and any disagreement among the
settle flops counts at once.

Elaboration gives each of the 6,052 voted cells a module of its own, but at
the defaults they have only 26 distinct netlists once the cell names, which
Yosys numbers across the whole block, are left out. The script checks each
distinct netlist once and counts every instance of it. A cell whose check
finds an error is never taken from that store, so the error names its
instance. With one gate of one ``mt_dice_bit`` changed in the netlist, the
check named that cell.

For condition 3 the script follows every ``mismatch`` output forward through
the flattened block, bit by bit. A net on the way may be read only by an OR
gate (``$or``, ``$reduce_or``, ``$logic_or`` or ``$reduce_bool``), whose
output is followed in turn, or by the ``d`` input of one of four registers of
the configuration unit, where the way ends:

==================== ========================================================
Register             Use
==================== ========================================================
``u_config_block``   per-block configuration mismatches, which feed
                     UPSET_CONFIG_COUNT through ``u_config_upset`` and bit 0
                     of the report
``u_control_upset``  control-state mismatches, which feed UPSET_CONTROL_COUNT
``u_region_upset``   stage 1 of the report for regions 1 to 3
``u_report_upset``   stage 2 of the report, which drives ``upset_report``
==================== ========================================================

Every ``mt_dice_bit`` is region 0, and the other cells take their region from
their place in the block: ``u_reset_sync`` and ``u_time_base`` region 1,
``u_link_aligner`` region 2, and ``u_payload_buffer``, ``u_packer`` and
``u_cfg_rad`` region 3. A cell elsewhere fails the check. A mismatch of region
0 must reach ``u_config_block`` and nothing else. One of regions 1 to 3 must
reach ``u_control_upset`` and exactly the bit of ``u_region_upset`` that
feeds its own report bit. The script finds that bit from stage 2, whose ``d``
bits 1 to 3 must be bits of stage 1 as they are, and whose bit 0 must be an OR
of every bit of ``u_config_block``. A mismatch must not reach stage 2
directly, because it would then arrive a cycle early. All four registers must
load every cycle, so a mismatch in cycle t is on ``upset_report`` in cycle
t + 2. Stage 1 may feed only stage 2, and ``upset_report`` may reach, through
any logic, no register but the packer's ``report_acc_reg``.

Any other reader, such as a multiplexer, a compare, a plain flop, another
voted cell or a port of the block, fails the check, and so does a mismatch
that misses its registers or is tied to a constant. So every corrected flip
sets its upset flag and its region's report bit, and nothing else in the block
ever sees it. A set whose netlist cannot be elaborated or read fails. To see
that the check can fail, we ran it at the small set on copies of the RTL with
the reset synchronizer's mismatch ORed into the aligner's report bit, with
the unit's own ``upset`` ORed into stage 2, with the chains' mismatch not
gated by the settle flops, and with ``upset_report[0]`` ORed into the
packer's link error flag. The check named each of them.

================ ============================ ================ ========
Parameter set    Voted cells                  Mismatch outputs Run time
================ ============================ ================ ========
defaults         5,909 mt_dice_bit, 142       6,052            33 s
                 mt_tmr_reg, 1 mt_reset_sync
small            5,909 mt_dice_bit, 134       6,044            31 s
                 mt_tmr_reg, 1 mt_reset_sync
large            5,909 mt_dice_bit, 146       6,056            36 s
                 mt_tmr_reg, 1 mt_reset_sync
================ ============================ ================ ========

The counts and times are from the run of the upset report release, most of
each time in Yosys's elaboration and flattening. Of the mismatch outputs,
5,909 are in region 0, 21 in region 1 (20 of the time base and the reset
synchronizer) and 60 in region 2 at every set, and 62, 54 and 66 in region 3
at the defaults, small and large sets. The release added 22 voted cells: the
REPORT_FIELD entry (nine start bits and the enable) as 10 ``mt_dice_bit`` in
the shadow page and 10 in the pack group's active copy, and the report's two
stages as ``mt_tmr_reg``. The readers it added are the report stages above.
The settle flops are inside the one reset synchronizer. The frame CRC release
had added 30 voted cells and no reader. The frame CRC's table entry (nine start bits and the enable)
has 10 ``mt_dice_bit`` in the shadow page (bytes 50 and 51, at 0x0132) and
10 in the pack group's active copy, and the five frame counters and the five
registers that keep their high bytes are 10 new ``mt_tmr_reg``. The
elaboration of the RTL at commit 11cbfb8 has 5,869 and 130 of them, and the
30 new instance names are exactly those. The automatic mode choice had added
12 voted cells and no reader: the six bits of AUTO_MAX_CELLS in the shadow
page (byte 48 of the settings page, at 0x0130) and six in the buffer group's
active copy. The flip proofs hold for any instance of the cell, so they cover
the new ones without a change. To see that the check can fail, we added a
multiplexer whose select is the mismatch of the buffer's ``u_head`` to a copy
of the small set's netlist, and the check named it. The check reads Yosys's
elaboration of the RTL, not the synthesized netlist.

Concurrent twins
~~~~~~~~~~~~~~~~

Each proved property is written a second time as concurrent SVA in a bound
checker, ``dv/checkers/mt_formal_*_checker.sv``, which these testbenches run:

========================================= ==========================================
Checker                                   Testbench
========================================= ==========================================
mt_formal_strobe_checker                  every top-level test (``mt_conc_tb``)
mt_formal_strobe_port_checker             every top-level test (``mt_conc_tb``); the
                                          proof reads the same file
mt_formal_time_base_checker               tb_mt_time_base
mt_formal_cfg_check_checker               tb_mt_cfg_rad, tb_mt_cfg_rad_modes
mt_formal_field_place_checker             tb_mt_packer (the file also holds
                                          mt_formal_field_frame_checker)
mt_formal_payload_buffer_checker          tb_mt_payload_buffer, tb_mt_payload_buffer_min,
                                          tb_mt_payload_buffer_max
mt_formal_link_lock_checker               tb_mt_link_aligner
mt_formal_tmr_reg_checker                 tb_mt_tmr_reg (against a fault-free
                                          register, under the test's own upsets)
mt_formal_dice_bit_checker                tb_mt_dice_bit (likewise)
mt_formal_event_counters_checker          tb_mt_event_counters, tb_mt_cfg_rad,
                                          tb_mt_cfg_rad_modes
mt_formal_reset_sync_checker              tb_mt_reset_sync (against a fault-free
                                          chain, under the test's own upsets)
========================================= ==========================================

The buffer's twin goes further than its proofs. It keeps the whole stream as a
queue of bits, and checks every payload bit of every frame (the address map
included) and the flag of every frame in which bits were cut or discarded, over
full and wrapped queues. Where the unit testbench changes the mode by a commit
it checks only frames in the threshold-sum mode. It also checks the whole
record, the choice and the cut flag of every frame in modes 6 and 7, the choice
in every cycle, and an empty queue after every decision in those modes.

The frame twin (``mt_formal_field_frame_checker``, bound to ``mt_packer``)
works out whether the table passes the check itself, and checks a data frame
only when it does, when the table stayed the same from position 58 to the
frame, and when the buffer's payload of a frame that takes it is zero from bit
P up. The table check's twin compares the mode, setting and payload bits with
the rules of every mode code once the settings have been steady for three
cycles. Its mode bit follows ``MT_MODES_PROVIDED``, which a testbench may
narrow.

The voter check has no twin, because it is a check of the netlist, not of a
trace.

Upset campaign
--------------

The campaign flips one copy of a hardened register at a time while the block
runs a top-level test. Since version 1.4 such a flip must show in the upset
report of the frame whose window holds its mismatch, and change nothing else
but that frame's CRC and the upset counters. Every copy flop of every
``mt_dice_bit`` and ``mt_tmr_reg`` is a target, and so is every flop of the
reset synchronizer (its three chains and their settle flops). The list comes
from the elaborated block (Yosys with ``read_slang --keep-hierarchy``), so an
instance added to the RTL joins the list without any edit:

============= ========= ====== ==================
Cell          Instances Copies Flops
============= ========= ====== ==================
mt_dice_bit   5,979     3      17,937
mt_tmr_reg    170       3      7,614 (WIDTH x 3)
mt_reset_sync 1                12
total         6,150            25,563
============= ========= ====== ==================

Version 1.4 added the report entry (twenty mt_dice_bit), the configuration
unit's two report stages ``u_region_upset`` and ``u_report_upset`` and the
six settle flops of the synchronizer. Version 1.5 adds 657 flops, which the
list took up without any edit. We compared it with the list of version 1.4
(commit 9af84ea) instance by instance:

=================================================== ============================ ===== ======
Instances                                           Cells                        Flops Region
=================================================== ============================ ===== ======
``u_cfg_rad.u_regs.u_settings``, bytes 56 to 60     21 mt_dice_bit               63    0
(pattern group, shadow)
``u_cfg_rad.u_pattern`` (pattern group, active)     25 mt_dice_bit               75    0
\                                                   ``u_copy`` (mt_tmr_reg)      39    3
``u_cfg_rad.u_test_regs`` (snapshot settings)       24 mt_dice_bit               72    0
\                                                   2 mt_tmr_reg                 27    3
``u_cfg_rad.u_windows``                             ``u_served`` (mt_tmr_reg)    6     3
``u_cfg_rad.u_config_block``                        2 bits wider                 6     3
``u_pattern_gen``                                   8 mt_tmr_reg                 156   2
``u_snapshot``                                      4 mt_tmr_reg                 213   3
=================================================== ============================ ===== ======

The runner gives every mt_dice_bit region 0 and every other cell the region
of its top-level unit, as the Interface specification ("Upset report") lists
them. The generator's voted state is in the aligner's region 2 and the
snapshot buffer's (run state, trigger crossing, the copy of its settings
taken at the arm, and the frame age) in region 3. Before any simulation the
runner checks that every hardened cell of the list has a region, so that a
unit added later cannot reach the simulations without one. The list gives each synchronizer flop
the cycles in which its flip shows as a mismatch, counted from the cycle
whose edge sees it, and takes them from how the flops connect. A flop that
loads a constant is the first of its chain and is not compared itself, so
its flip shows one cycle later only (1). A flop that feeds another flop
directly, which is a first settle flop, shows it in its own cycle and in the
next (0,1). Every other flop shows it in its own cycle (0).

``dv/upset/list_flops.py`` writes the list, ``dv/upset/run_upsets.py`` runs
the injections and ``dv/upset/write_table.py`` writes the result table. The
same script lists every unprotected flop from the flop cells of the elaborated
block. Yosys's ``opt_clean`` runs first, because ``read_slang`` turns loop
indices and function variables into registers that nothing reads.

Injection
~~~~~~~~~

The stimulus and the expected file come from the usual first two steps of a
top-level test (pass A and the reference model, through
``dv/run_top_test.py``). The third step runs ``mt_upset_tb``
(``dv/tb/upset``), which instantiates ``mt_conc_tb`` unchanged with the block
and adds the injections and a monitor of its own.

At the chosen cycle the copy register is forced 0.1 ns after the falling edge
to its present value with the one bit inverted, and released 0.8 ns later. The
register keeps the forced value until the next rising edge loads its normal
next state, so exactly one clock edge sees the flipped bit, as after a real
upset of the stored value. A copy of an ``mt_tmr_reg`` is forced as a whole
because a bit of a variable cannot be forced on its own. Between two edges its
other bits do not change anyway.

Several injections share one simulation, 12 crossings apart, so each is
judged alone. The injection cycle is drawn (seeded) from the first 26 cycles
of its 12-crossing slot, which gives every phase of the slot. An injection is
judged on the frames from its cycle up to the next injection. If the previous
injection left output events in the last 3 crossings of its own window, or got
out of its allowed frames (propagated, hang or, for unprotected flops,
finding), the next one is judged again in a later simulation. An upset that
got out may still sit in the block's state when its window ends, as the
payload buffer's pointers once did, and show up only in a later window.
Injections are placed in the long stretch of traffic of the test, between the
commit of the bring-up and the register reads at the end.

To trace one run, the runner takes a flop alone at a given cycle
(``--flop INSTANCE.REGISTER[BIT] --at CYCLE``), in a simulation of its own
that is judged up to ``--spacing`` crossings after the injection.

A second kind of run takes one injection per simulation, at a cycle drawn from
the whole test, from the first frame to the read of UPSET_CONFIG_COUNT at the
end, where the simulation stops. In ``commit_live`` most of that time is I2C
writes, and two commits change the weights and the packing table under
traffic, so these runs reach the I2C target, the held writes and the commit
machine while they work. The I2C reads are checked too, by the testbench's own
scoreboard, and a wrong byte counts as a wrong output word.

Runs inside events
~~~~~~~~~~~~~~~~~~

In the shared runs no fast command (other than the crossing reset at the
wrap), relock, output link reset, lost link or commit falls inside an injection
window. A third kind of run aims at them. Each run is one injection in its own
simulation of a top-level test in which these events happen. The flop belongs
to the unit that handles the event, and the cycle lies inside the event:

================================= ============== ===========================
Test (seed)                       Event          Flops
================================= ============== ===========================
``relock`` (2)                    relock         time base
``crossing_reset_off_wrap`` (2)   crossing reset time base
\                                 commit         commit machine
``out_link_reset`` (2)            training       training count
\                                 commit         commit machine
``threshold_out_link_reset`` (8)  training       training count
\                                 training       payload buffer
``link_loss`` (2)                 lock change    link aligner
``threshold_shrink_p`` (1)        commit         payload buffer
\                                 commit         commit machine
================================= ============== ===========================

The flop groups are the hardened copies under these instances:

============== ================================================== =====
Group          Instances                                          Flops
============== ================================================== =====
time base      ``u_time_base``                                    1,236
commit machine ``u_cfg_rad.u_commit``, ``u_time_base.u_commit``   285
training count ``u_packer.u_train_left``, ``u_time_base.u_train`` 198
payload buffer ``u_payload_buffer``                               834
link aligner   ``u_link_aligner``                                 3,780
============== ================================================== =====

The events are taken from the reference model's run of the test
(``dv/upset/events.py``), not from the block. Each one covers the cycles in
which its unit works on it:

============== ==============================================================
Event          Cycles
============== ==============================================================
relock         from three slots before the relocking strobe (the stray
               strobes that lead to it) to two slots after it
crossing reset from one slot before the token that carries the command to two
               slots after it
training       from the token of an output link reset to one slot past the
               first data frame after the training frames
lock change    from seven crossings before a link is lost or locks, the
               longest run that a lock or a drop can rest on, to two slots
               after
commit         from one slot before the commit decision to one slot past the
               pack group's switch, 58 cycles after it
============== ==============================================================

For each run a row of the test is drawn, then one of its events, a cycle inside
it and a flop of the group, all from ``UPSET_SAMPLE_SEED``. The simulation
starts at reset, like the test, and stops 12 crossings after the frame of the
injected crossing, or at the end of the test. Frames are checked from the
first one, and I2C reads as in the single runs. The lock changes of the
bring-up are events too, since the checked frames start before them.

Event-handling registers
~~~~~~~~~~~~~~~~~~~~~~~~

The runs inside events draw a handful of flops, and so can miss a whole
register. A fourth kind of run takes every flop of the registers that handle
an event and flips each one at least once while that event runs. The groups
are picked by hierarchy from the flop list of ``make upsets-flops``, and
``dv/tests/cases/upset_events.txt`` gives each group its event, its tests and
its instance paths:

====================== ================================================ ===== =============== =====================================
Group                  Registers                                        Flops Event           Tests (seed)
====================== ================================================ ===== =============== =====================================
training count         ``u_packer.u_train_left``                        24    training count  ``train_count_edges`` (2), then
                                                                                              ``threshold_train_commits`` (52)
payload buffer         ``u_head``, ``u_tail``, ``u_occupancy``,         357   commit          ``threshold_mode_switch`` (46),
                       ``u_append``, ``u_cut``, ``u_cap``,                                    ``threshold_shrink_p`` (1),
                       ``u_discard_seen``, ``u_pending_trunc``,                               ``threshold_out_link_reset`` (8,
                       ``u_decision`` and the queue's ``u_head_index``                        training)
                       and ``u_push_index`` of ``u_payload_buffer``
commit machine         ``u_cfg_rad.u_commit``, ``u_time_base.u_commit`` 285   commit          ``mode_changes`` (33),
                                                                                              ``threshold_shrink_p`` (1)
time base              ``u_phase``, ``u_locked``, ``u_relock``,         300   relock          ``relock_each_q`` (5),
                       ``u_slot_err``, ``u_strobe_err``, ``u_first``,                         ``relock`` (2),
                       ``u_wrap``, ``u_restart``, ``u_cnum_next`` and                         ``threshold_relock`` (8)
                       ``u_orbit`` of ``u_time_base``
aligner, link loss     ``u_lock_flag``, ``u_lock_offset``,              432   lock change     ``link_loss`` (2),
                       ``u_loss_count`` and ``u_captured_valid`` of                           ``threshold_link_loss`` (8)
                       every ``u_link_aligner`` link
training flags         ``u_time_base.u_train``                          174   training        ``threshold_train_commits`` (52)
aligner, relock        as for link loss                                 432   relock          ``relock_each_q`` (5),
                                                                                              ``threshold_relock`` (8)
total                                                                   2,004
====================== ================================================ ===== =============== =====================================

The events and their cycles are those of the runs inside events, with one
more. The packer's training count holds the frames still owed from the pack
position of the reset's crossing (59 cycles after its token) to that position
of the last training crossing, where it reaches zero. Its flops are injected
only in these cycles, which is the event "training count". The aligner's run
counters (``u_run_counts``, 3,456 flops) and the record bounds queue entries of
the payload buffer (504 flops) are data rather than control state and are
left out.

The 24 flops of the training count are injected as in the shared runs: the
injections of a simulation lie at least 12 crossings apart, each one is judged
alone on the frames up to the next, and one that leaves output events near the
end of its window makes the later ones run again. A training run of
``threshold_train_commits`` holds one injection and a long run of
``train_count_edges`` (about 86 crossings) holds up to seven. Every flop is
injected once in each of the two tests, so once in the encoder mode and once
in the threshold-sum mode.

The other groups have far more flops than their tests have events, so their
injections come in batches. A batch takes one simulation of the test and
places its injections at least ``UPSET_EVENT_GAP`` (3) cycles apart, each in
the cycles of one of the test's events, with the flops dealt out at random
(``UPSET_SAMPLE_SEED``). A flipped copy is outvoted at the clock edge that
loads from it and is loaded again from the vote, so the next injection meets
the same state as it would alone. The upset pulse of a flip reaches the
monitor one cycle later, inside its own injection's window. A wrong word,
though, leaves up to a latency later, in the window of another injection. So a
batch counts only when no output event at all follows its first injection.
Each injection is then masked or detected_counted by its own window. If any
wrong, missing or unexpected frame or wrong I2C read shows up, every injection
of the batch is run again alone, one per simulation, as in the runs inside
events. Note that a clean batch rests on the flips not undoing each other's
effects. For a flip that is outvoted this is the case, but a flop that is not
outvoted could in principle have its effect hidden by a later flip in the same
batch, which no single-flip run would see.

The tests take turns, and each simulation holds as many injections as the
cycles of the test's events allow. The flops of the groups above took 20
simulations in all.

Outcome of a run
~~~~~~~~~~~~~~~~

The monitor compares every frame at ``m_link_strobe`` with the expected file,
checks that the words stay unchanged for the rest of the slot, and notes a
missing or unexpected frame. It logs the whole of every wrong frame and the
packing table of the frames. Each table is logged with the cycle of its first
frame, from the timeline that the testbench keeps for its CRC monitor,
because the test's own active copy follows a commit only one slot after
that frame. It also watches the two upset pulses of the
configuration unit (``config_upset_reg`` and ``control_upset_reg``), which
feed UPSET_CONFIG_COUNT and UPSET_CONTROL_COUNT. The counters are not read
over I2C, because the stimulus carries no upset records for the model to
count, so a pulse in the injection's window stands for the count.

The reference model sees no flip, so every expected frame carries a report
of 0. The runner works out the frame that must carry each flip from the
specification (Interface specification, "Upset report"):

1. The flop's region comes from its place in the hierarchy:

   ====== ============= =====================================================
   Bit    Region        Flops
   ====== ============= =====================================================
   0      configuration every ``mt_dice_bit``, wherever it is
   1      time base     ``u_time_base`` and ``u_reset_sync``
   2      link aligner  ``u_link_aligner``
   3      control       ``u_payload_buffer``, ``u_packer`` and every
                        ``mt_tmr_reg`` of ``u_cfg_rad``
   ====== ============= =====================================================

   A flop outside these has no verdict.
2. The mismatch cycle is the injection cycle, since the edge that ends it is
   the one that sees the flipped copy. For a synchronizer flop the list gives
   the cycles, as above.
3. The data frames of the run come from the reference model's own run of the
   stimulus (``dv/upset/events.py``), with the training frames left out. A
   mismatch in cycle t goes to the first data frame whose strobe S has
   t <= S - 7. If a reset comes first, the flip has no verdict, and so has a
   synchronizer flip in reset or in the two cycles after it.
4. Each such frame must equal its expected frame with the region's bit set
   in the report field and the CRC field made again. The runner has its own
   CRC-16 (``dv/upset/stream.py``), which it checks against the worked
   examples of the specification before a run starts.

For example, with data frames at cycles 1000 and 1013, a flip of an aligner
copy in cycle 994 must leave the frame at 1000 as expected and set bit 2 of
the frame at 1013, whose CRC changes with it. A flip in cycle 993 sets bit 2
at 1000 only, and the frame at 1013 must stay as expected. A first settle
flop flipped in cycle 993 must set bit 1 in both frames, and the first flop
of a chain flipped then must set it at 1013 only.

Several flips of one simulation may share a frame, as in the batches of the
event-handling registers. A wrong frame then counts as explained when its
report holds exactly the bits that the run's flips require there, and the
frame is otherwise the expected one with its CRC made again. Explained
frames are taken out, and every other output event is charged to the window
it falls in, as before. A frame whose report field is disabled must not
change at all. ``dv/upset/test_reports.py`` checks these
rules on the frames of the specification's examples (``make upsets-check``,
which runs ahead of the flop list).

================= ==========================================================
Outcome           Meaning
================= ==========================================================
reported          the region's bit in its frame (both frames of a first
                  settle flop, where they differ), every other bit of every
                  frame right, every checked I2C read right, and an upset
                  pulse in the window
field_off         the report field off in that frame, every frame right,
                  and an upset pulse in the window
finding           anything else: a missing, late or extra report bit, a
                  wrong region, a CRC not made again, another wrong bit or
                  word, a missing or unexpected frame, a wrong I2C read,
                  no upset pulse, or the flip counted in the wrong counter
                  or the wrong number of times
error             no verdict (the simulation stopped early, an event came
                  before the first injection, the testbench's scoreboard
                  saw a mismatch that the monitor did not, the flop has no
                  region, its report frame lies past the end of the run, or
                  a reset clears its report)
================= ==========================================================

The counter check reads the configuration unit's two counting pulses
(``config_upset_reg`` for UPSET_CONFIG_COUNT and ``control_upset_reg`` for
UPSET_CONTROL_COUNT). A flip of region 0 must give one configuration pulse
per mismatch cycle and no control pulse, and a flip of regions 1 to 3 the
reverse, so a first settle flop gives two control pulses. A window shorter
than 8 cycles, as in the batches of ``make upsets-event-flops``, may hand its
pulses to the next one, so there the run's totals are compared with the sum
over its flips instead. A sample of 12 protected flops (``make
upsets-protected UPSET_SAMPLE=12 UPSET_JOBS=2``) passed this check, 12 of 12
reported and counted in their own counter. On version 1.5 the whole list ran
with it in ``upset_pattern`` (see Results), while the other steps of the
campaign have not.

A run meets the target when it is reported or field_off. ``write_table.py``
fails below 99.5% of the runs, or on any run without a verdict, and lists
every finding with its note.

The testbench's scoreboard prints only its first 30 mismatches, and at most
three wrong links of a frame. With the report on, a batch of flips passes
that many in its report frames alone, so a wrong I2C read later in the run
would not be printed. At the end of every run the monitor therefore logs the
scoreboard's count of mismatches. Where the printed lines run out, a run that
checks reads gets a verdict only when that count equals what the monitor's
own wrong frames give (at most three per frame), so that no other mismatch
can hide behind them.

Unprotected flops
~~~~~~~~~~~~~~~~~

To show that the monitor is not blind, ten datapath registers of the packer,
normalizer and dense layer (``dv/tests/cases/upset_datapath.txt``) are flipped
as a second list, each at 8 crossings. Each of the 80 injections runs in a
simulation of its own (the runner's ``--alone``), at the cycle that a shared
simulation would give it, and is judged up to a latency and a slot after the
next injection's slot would start. An upset that gets out therefore leaves no
later injection without a verdict. These runs do not count toward the
target. The check fails unless at least one of them changes the output and
every one has a verdict. A flop whose flips never reach the outputs does not
fail it on its own.

The specification allows an upset in an unprotected flop to spoil the frames
of the current and the next crossing only. In the threshold-sum mode it may
instead spoil the records of those two crossings wherever they leave, and
move the later records within the stream as long as each arrives intact
(Interface specification, "Radiation hardening"). We check this on a seeded sample of
1,000 of the 24,037 unprotected flops (``UPSET_DATAPATH_SAMPLE``), each flipped
once in ``encoder_long`` and once in ``threshold_long``. The seeds are 3 and
44 (``UPSET_ENCODER_SEED``, ``UPSET_THRESHOLD_SEED``), whose tables have the
frame CRC field on, at bit 16 of 4 links and at bit 192 of 7 links. The 74 flops of the
RAM and synchronizer wrappers are left out, because they become a macro or a
synchronizer cell after synthesis. The injections share simulations, 12
crossings apart in the encoder mode and 24 in the threshold-sum mode. The wider
spacing gives a record that took the flip time to leave the buffer before the
next injection. An encoder simulation takes up to 334 injections
(``UPSET_DATAPATH_PER_SIM``), a threshold-sum one 100
(``UPSET_THRESHOLD_PER_SIM``), because a flip that shifts the record stream
spoils every later window of its simulation.

Every bit of the packer's output register (``u_packer.link_data_reg``, 416
flops at the defaults) joins the sample in both tests
(``UPSET_OUTPUT_REGISTER``), in place of the few of its bits that the draw
picks. Its flips matter for the frame CRC. The register holds the frame for
the whole slot, so a flip there shows as words that change after the strobe,
and the frame that the back end receives then fails its CRC. The runner
checks every output register flip against the packing table at its cycle and
gives it no verdict unless the CRC field is enabled there.

A crossing is in flight from the slot in which its link words arrive to the
end of the slot in which its frame is held, so about six crossings are in
flight at any cycle. The classifier maps every wrong word to its frame (a word
that changes after the strobe belongs to the frame of that strobe) and gives
one of these outcomes:

========= ====================================================================
Outcome   Meaning
========= ====================================================================
masked    every frame right
detected  confined as below, and every wrong frame fails its frame CRC
confined  every wrong frame is that of a crossing in flight at the injection,
          or of the crossing after it (confined by frames)
records   not confined by frames, but in ``threshold_long`` every change lies
          in the records of such a pair of crossings, or in the other fields
          of their two frames (confined by records, see below)
finding   anything else, such as a changed later record, a third crossing's
          frame in the encoder mode, or a missing or unexpected frame
error     no verdict, as for the protected flops
========= ====================================================================

The runner computes the CRC itself, as the specification defines it
(Interface specification, "Frame CRC"), from the frame contents that the
monitor logs with every wrong word and from the links and CRC start of the
packing table. A wrong frame fails its CRC when the expected frame is a data
frame whose enabled CRC holds and the frame that the block sent does not. For
example, with the CRC at bit 48 of two links, a flip of bit 5 of link 0 after
the strobe leaves the field at 0xF3FC where the changed words need another
value. A detected run is good, like a confined one, but it must still be
confined, so a failing CRC never excuses a third crossing's frame. A flip of
the output register that leaves a word of an enabled link wrong while the
frame's CRC still holds is a finding. The write-up of ``make
upsets-unprotected`` fails when none of the output register flips is
detected.

A run is judged by its records only where the frames alone do not confine
it. The monitor then logs the whole of every wrong frame and the packing
table, and ``dv/upset/stream.py`` reads the block's stream and the expected
stream from the same sync frame. The sync frame is the last one ahead of the
injection whose record pointer is set. Records are matched by their order
from there, since every crossing appends exactly one record, and a record
ends where its cell count says or where the next record pointer starts the
next one. For some crossing in flight and the crossing after it, the run
is confined by records when all of these hold:

* every other record is bit for bit the expected one, whatever frame and bit
  position it leaves at (a record that the window ends in is compared on the
  part that both streams have sent), or has grown as below;
* every other frame has the expected header, crossing tag, mode, error flags,
  module sum and idle bits, so that a later record cut because the spoiled
  record took its room shows as a finding, through its own truncation bit and
  through the frame's truncation flag. The one exception is a frame that only
  loses its truncation flag because the record of its own crossing grew;
* where the expected frame carries a CRC that holds, the CRC of every other
  frame holds for what that frame carries, even where a moved record changed
  it;
* the record pointer of every other frame gives the first record start of the
  block's own stream, and no payload bit is set after the last record due;
* no word changes after the strobe, other than in the two frames.

Since version 1.5 the payload buffer cuts a record whose map count, count
field and length disagree to the smallest of the three, so a flip in the
selector can shorten the record of its crossing but never lengthen it. A
shorter record leaves more room in the queue, and a later record that the
expected stream cut for room may then keep more of its cells, or all of them
and lose its truncation bit (Interface specification, "Radiation
hardening"). Such a record has grown when it has the expected record's
crossing number and error bits, more cells than the expected record, a map
whose lowest bits are exactly the expected map, the expected codes in the
first slots, and a count, map and length that agree. For example, a record
cut to cells 3 and 9 may come out with cells 3, 9 and 20 and its truncation
bit clear, but not with cells 3 and 20, and not longer than its count. A
record that the expected stream sent whole must still arrive whole.
``make upsets-check`` holds worked records of both kinds.

A run without frame contents or packing table in its log, or whose expected
stream does not read back, is a finding. The runner's ``--carry`` option still
gives the older frame rule (one later frame of a queued record, the
``carried`` outcome), but the make targets no longer use it.

Each injection is judged on the frames up to the next one. Once a window ends
with wrong words in its last 3 crossings, or is a finding, every later
injection of that simulation is judged again in a new one (up to 16 rounds), so
that each wrong word is charged to exactly one injection. The testbench's own check of the
threshold-sum record stream complains about the records of wrong frames. Its
lines are accepted where the monitor saw wrong words, and make the run an
error where it did not. The testbench's back-end CRC monitor reports a
failing CRC or words that change inside a slot, and each of its lines must
name a frame in whose slot the monitor saw a wrong word, or the run is an
error. ``write_table.py --datapath`` fails on any finding or
run without a verdict, and when no run changed the output.

Running it
~~~~~~~~~~

Each step of ``make upsets`` is also a target of its own:
``upsets-protected``, ``upsets-datapath``, ``upsets-live``,
``upsets-events``, ``upsets-event-flops`` and ``upsets-unprotected``. With
``UPSET_FLOPS_DONE=1`` a step takes the flop lists of an earlier ``make
upsets-flops``, so a whole list can run in several tests in turn.

``make upsets`` first lists the flops (``make upsets-flops``). It then takes a
seeded sample of 300 flops (``UPSET_SAMPLE``, ``UPSET_SAMPLE_SEED`` = 1) in two simulations of
150 injections, the unprotected list, and 24 single runs in ``commit_live``
(``UPSET_LIVE``, ``UPSET_LIVE_TEST``, ``UPSET_LIVE_SEED``). After these come 6 runs inside events
for each of the six tests (``make upsets-events``, with ``UPSET_EVENT_RUNS``
and ``UPSET_EVENT_TESTS``), the flops of the event-handling registers (``make
upsets-event-flops``, with ``UPSET_EVENT_FLOPS`` and ``UPSET_EVENT_GAP``) and
the 1,000 unprotected flops in each mode (``make upsets-unprotected``). Ahead of its sample, ``make upsets-unprotected``
runs the flop of an earlier finding alone at its cycle, with its own table and
verdict: ``u_threshold_sel.partial_reg[43]`` at cycle 118,075 of
``threshold_long`` (seed 40), judged by records over 180 crossings
(``UPSET_FIXED_FLOPS``, ``UPSET_FIXED_AT``, ``UPSET_FIXED_SPAN``), which reach
the later frames that it once spoiled. Every part runs three simulations at
a time (``UPSET_JOBS``), the event parts with ``make -k``, so that a failing
verdict of one still lets the others finish. Each list has its own table and
verdict. A simulation that runs past ``UPSET_TIMEOUT`` seconds of wall time
(3,600) counts as hung. ``make upsets UPSET_ALL=1`` takes the whole protected
list instead of the sample, in 16 simulations of up to 1,672 injections. ``UPSET_TEST`` names the test of the shared simulations
(``encoder_long`` by default) and ``UPSET_SEED`` its seed (2 by default). The
mode 6 run, for example, is ``make upsets UPSET_ALL=1 UPSET_TEST=auto_long
UPSET_SEED=1``. ``UPSET_INSTANCES`` restricts the protected list to the
instance paths that a regular expression matches, for example
``UPSET_INSTANCES='^(u_pattern_gen|u_snapshot)\.'``. The tables are written
to ``$(BUILD)/upsets``, and the listing files there give every run that was
not masked.

``make upsets-campaign`` runs the whole campaign: the flop list, the whole
protected list once in each test of ``UPSET_WHOLE_TESTS`` (``encoder_long``
seed 2, ``threshold_long`` seed 8, ``auto_long`` seed 1,
``encoder_b_long`` seed 4 and ``upset_pattern`` seed 311, each with its own
table ``protected_TEST_SEED_table.txt``), and then the datapath list, the single
runs, the runs inside events, the event-handling registers and the
unprotected sample, with ``make -k``. With two simulations at a time it is
``make upsets-campaign UPSET_JOBS=2 SIM_THREADS=1``.

On version 1.4 a simulation of 1,672 injections, the size of those of a
whole list, took 69 s at a load average of 8 and a run of 150 took 126 to
133 s at 14, so a whole list of 15 simulations should take 10 to 20 minutes
at two at a time, and the four lists 40 to 80 minutes. With the other steps
(about 40 minutes for the datapath list, 10 to 20 for the single runs, 15 to
30 for the runs inside events, 10 for the event-handling registers and 30 to
45 for the unprotected sample, from the runs below and those of version 1.3)
we expect the whole campaign to take 2.5 to 4 hours.

Each event run simulates the whole bring-up of its test, about 130,000
cycles, because the events come after it. That took 2 to 2.5 minutes per run
on a loaded machine, so six runs per test keep the 36 runs near half an hour at
three simulations at a time. Note that 36 runs without a failure bound the
failing share only below 8% (95% confidence). They show that the events are
handled. The runs of the event-handling registers (below) put enough
injections inside the events to show the 99.5% figure there as well.

========================================== ========== =============
Run                                        Injections Time
========================================== ========== =============
``make upsets`` before the event runs and
the unprotected sample (300, 80 and 24),
each datapath injection in a simulation
of its own                                 404        about 61 min
whole list in ``encoder_long``             24,060     5 min 25 s
whole list in ``threshold_long``           24,060     3 min 38 s
single runs in ``commit_live``             200        18 min
whole list in ``auto_long``                24,264     18 min 43 s
whole list in ``encoder_long``             24,264     12 min 27 s
``make upsets-unprotected``                2,001      11 min 50 s
``make upsets-event-flops``                2,028      13 min 28 s
========================================== ========== =============

The last four rows ran on commit 05c27dc, three simulations at a time, on
a machine that other jobs kept at a load average of 27 to 40 on its 8 cores.
The first row is the sum of the protected sample (48 s), the datapath list
(37 min 55 s) and the commit_live runs (22 min 3 s) of one ``make upsets``
on commit fbc962c, two simulations at a time at a load average of 20 to 41.
It took 2 min 38 s on earlier RTL, when the datapath list shared simulations.

Generator and snapshot
~~~~~~~~~~~~~~~~~~~~~~

In the four long tests the pattern generator is off and the snapshot buffer
was never armed, so their hardened state holds still and a flip there is
corrected without ever being used. ``upset_pattern`` (top-level case, seed
311) keeps both at work through its injections. It brings the block up with
the tag, frame CRC and upset report fields kept in the table, loads 4 or 8
entries of the pattern memory, switches 4 to 8 drawn links to the generator
(disabled first, then enabled, as the pattern tests do) and arms the snapshot
on the output frames with no trigger kind. It then runs 20,000 crossings of
mixed cells without any register access, which is where the campaign
injects. The snapshot stays armed all that time, so its ring pointer, entry
count and frame age move every crossing, and the generator reads and checks
an entry every crossing. After the stretch the test triggers the snapshot by
hand, reads its status and entries once it has stopped, and reads the
generator's status, all checked against the model. It reads no snapshot
status while armed, because the ring pointer changes every crossing and the
model refuses a read that lands near a change.

Since the test keeps the report and CRC fields itself, any seed serves the
campaign. At seed 311 the stretch holds 1,676 injections, so the whole list
takes 16 simulations.

Seeds
~~~~~

The report is checked only where the packing table enables its field, and
the CRC that covers it only where the CRC field is on. The testbench draws
each field for half of its tables, so the campaign's seeds are those of the
tests whose every table enables both fields:

================================ ==== ===================================
Test                             Seed Where
================================ ==== ===================================
``encoder_long``                 2    ``UPSET_SEED``, ``UPSET_WHOLE_TESTS``
``threshold_long``               8    ``UPSET_WHOLE_TESTS``
``auto_long``                    1    ``UPSET_WHOLE_TESTS``
``encoder_b_long``               4    ``UPSET_WHOLE_TESTS``
``upset_pattern``                311  ``UPSET_WHOLE_TESTS``
``commit_live`` (both tables)    8    ``UPSET_LIVE_SEED``
``relock``                       2    ``UPSET_EVENT_TESTS``
``crossing_reset_off_wrap``      2    ``UPSET_EVENT_TESTS``
``out_link_reset``               2    ``UPSET_EVENT_TESTS``
``threshold_out_link_reset``     8    ``UPSET_EVENT_TESTS``
``link_loss``                    2    ``UPSET_EVENT_TESTS``
``threshold_shrink_p``           1    ``UPSET_EVENT_TESTS``
================================ ==== ===================================

``make upsets-seeds`` finds such seeds again after a change to the random
draws. It runs pass A of each test from seed 1 up and takes the first seed
whose stimulus writes the enable bit of the CRC entry (0x0133) and of the
report entry (0x0135) every time it writes them. Pass A takes a few seconds.
The tests that commit four or five random tables (``threshold_train_commits``
and ``threshold_mode_switch`` among them) had no such seed among the first 60,
since each table keeps both fields only one time in four. Those keep their
seeds, and a flip whose frame has the report field off is judged by the
field_off rule.

Results
~~~~~~~

On the RTL of commit b279488, whose aligner keeps the quiet count per leader
with a first bit per link (twelve new mt_tmr_reg of 1 bit, 36 copy flops),
the whole protected list ran in ``upset_pattern`` (seed 311) with ``make
upsets-protected UPSET_ALL=1 UPSET_TEST=upset_pattern UPSET_SEED=311
UPSET_JOBS=3``: 25,599 of 25,599 flops were counted in their own counter and
reported in their own region and frame, with every other bit right (none of
them in two frames), in 867 s at a load average of about 5 to 17. The
aligner's 3,996 copy flops were all among them. On the RTL of commit 5cbb9fc
before it the same run gave 25,563 of 25,563 in 835 s.

Version 1.5 was run on the RTL of commit 55efdcb, which was that of the
release before the aligner's lock rule changed, with the runner and testbench of the commits after it, three
simulations at a time for each target (``UPSET_JOBS=3``, ``SIM_THREADS=1``)
after one ``make upsets-flops``. Other jobs kept the machine at a load
average of 16 to 52 on its 8 cores. Up to three of these targets ran at the
same time, beside the top-level cases named below:

============================================ ====== ======== ========= ======== ==========
Target (test, seed)                          Flops  reported field_off findings Time
============================================ ====== ======== ========= ======== ==========
``upsets-protected``, sample of 300          300    300      0         0        8 min 3 s
(``encoder_long``, 2)
the same (``threshold_long``, 8)             300    300      0         0        11 min 15 s
the same (``auto_long``, 1)                  300    300      0         0        34 min 51 s
the same (``encoder_b_long``, 4)             300    300      0         0        8 min 25 s
(A) units outside the configuration unit,    6,738  6,738    0         0        37 min 0 s
and its cells of version 1.5
(``upset_pattern``, 311)
(B) the configuration unit's other voted     1,026  1,026    0         0        9 min 33 s
registers (``upset_pattern``, 311)
(C) active configuration bits                8,898  8,898    0         0        18 min 51 s
(``upset_pattern``, 311)
(D) shadow configuration bits                8,829  8,829    0         0        8 min 19 s
(``upset_pattern``, 311)
whole list (``encoder_long``, 2)             25,491 25,491   0         0        23 min 31 s
============================================ ====== ======== ========= ======== ==========

The sample draws the same 300 flops in each test: 226 of the configuration
unit, 42 of the aligner, 15 of the time base, 10 of the payload buffer, 5 of
the pattern generator and 2 of the snapshot buffer (214 of mt_dice_bit, 86
of mt_tmr_reg). Every one was counted in its own counter and reported in its
own region and frame, and none in two frames.

In ``upset_pattern`` the generator drove links 0, 1, 10 and 11 from 4
entries at slip 27, and the snapshot stayed armed on the output frames. The
four targets (A to D, by ``UPSET_INSTANCES``) split the whole list. Target A
took every flop of the aligner (3,888), the time base (1,236), the payload
buffer (882), the snapshot buffer (213), the generator (156), the packer (24)
and the synchronizer (12), and the configuration unit's 327 flops of version
1.5 (its pattern group, snapshot settings, ``u_copy``, ``u_refused``, the
generator's error counter, ``u_served`` and the widened ``u_config_block``).
Target B took the configuration unit's other voted registers (I2C target,
commit machine, table check, event and frame counters, the held writes and
the report stages), and targets C and D its older configuration bits, the
active copies and the shadow copies. All 25,491 flops were counted in their
own counter and reported in their own region and frame, with every other bit
of every frame equal to the model's, and none in two frames. The times
differ mostly with the load, which fell from about 45 to about 10 while
they ran.

Of the four older tests only ``encoder_long`` ran the whole list
(``make upsets-whole-encoder_long-2``). The single runs,
the runs inside events, the event-handling registers, the datapath list and
the unprotected sample were not run on version 1.5, so their rows below are
of version 1.4. The
record rule of the unprotected sample changed with version 1.5 (grown
records, see "Unprotected flops") and was checked only on the worked records
of ``make upsets-check``.

To see that the new regions are judged, the snapshot's mismatch was moved
from region 3 to region 2 in a copy of rtl/mt_conc.v and the runner pointed
at the copy (``--rtl-root``) in ``upset_pattern``. Flips of
``u_snapshot.u_run_state`` and ``u_snapshot.u_frame_age`` were both findings
("report 4, flips give 8"), and a flip of the generator's ``u_valid_a`` was
reported, in 11 minutes for the three.

``upset_pattern`` itself passed as a top-level case in the simulator (``make
top-upset_pattern TOP_SEED=311``): 43,100 frames, 43,897 records and 187 I2C
reads equal to the model's, the latency 64 over all 20,000 crossings of the
stretch, in 25 min 23 s at a load of about 45.

Version 1.4 was run on commit 22f79b9, whose RTL is that of the report,
its two stages and the settle flops, at most two simulations at a time
(``UPSET_JOBS=2`` or two targets with ``UPSET_JOBS=1``, ``SIM_THREADS=1``)
with each step as its own target and ``UPSET_FLOPS_DONE=1`` after one
``make upsets-flops``. The protected sample and the single runs ran on the
commit before it, whose RTL differs in two comments, with the monitor's own
table log only (the single runs' frames lie far from their table changes).
The machine ran at a load average of 7 to 14. The protected list holds
24,834 flops.

============================================ ===== ======== ========= ======== ==========
Target (test, seed)                          Flops reported field_off findings Time
============================================ ===== ======== ========= ======== ==========
``upsets-protected``, sample of 300          300   300      0         0        2 min 20 s
(``encoder_long``, 2)
``upsets-protected``, sample of 1,672 in one 1,672 1,672    0         0        1 min 15 s
simulation (``threshold_long``, 8)
the same (``auto_long``, 1)                  1,672 1,672    0         0        1 min 57 s
the same (``encoder_b_long``, 4)             1,672 1,672    0         0        1 min 30 s
``upsets-live`` (``commit_live``, 8)         24    11       13        0        18 min 21 s
``upsets-events``                            36    30       6         0        12 min 24 s
``upsets-event-flops``                       2,028 1,530    498       0        8 min 22 s
============================================ ===== ======== ========= ======== ==========

In the protected sample 231 flops were of the configuration unit, 44 of the
aligner, 15 of the time base and 10 of the payload buffer (217 of
mt_dice_bit, 83 of mt_tmr_reg), each reported in its own region and frame.
The samples of 1,672 (``UPSET_SAMPLE=1672 UPSET_PER_SIM=1672``), each one
simulation as large as those of a whole list, took the same flops in each
test: 1,269 of the configuration unit, 259 of the aligner, 86 of the time
base, 54 of the payload buffer, 2 of the packer and 2 of the synchronizer
(a second settle flop and a first one), all reported. They ran one
simulation at a time, beside the runs inside events.
The 13 single runs with the field off all lie before the first frame of the
bring-up's table (cycle 129,320), while the bring-up writes the whole
configuration. That is about half of ``commit_live``, whose two later tables
both enable the field. In the event-handling registers the field was off
in 498 runs, nearly all in the tests that commit random tables
(``mode_changes``, ``threshold_mode_switch`` and
``threshold_train_commits``). The rest came before the bring-up's table took
effect, while the links locked after reset or inside the bring-up's own
commit.
Every batch was clean, so none was run again alone. The 36 runs inside
events hit every row of the table in "Runs inside events", and their six
runs with the field off lie inside the bring-up's commit or in the links'
first lock after reset.

Beside the targets, a few runs checked the rule where it is easy to get
wrong, in ``encoder_long`` (seed 2):

* Four flops of the synchronizer (the first and second flop of a chain, a
  first and a second settle flop) and seven copy flops of the configuration
  unit's stages ``u_region_upset``, ``u_report_upset``, ``u_config_block``,
  ``u_config_upset`` and ``u_control_upset``, three times each: 33 of 33
  reported, in region 1 for the synchronizer and region 3 for the stages.
* Four synchronizer flops alone, each flipped in cycle 131,456, which is
  S - 7 of the frame at 131,463: a chain's second flop and a second settle
  flop reported at 131,463 only, the first flop of a chain at 131,476 only,
  and a first settle flop in both frames.
* The planted bug ``report_wrong_region`` (the aligner's mismatch in place of
  the time base's in bit 1), through the runner's ``--rtl-root``: a flip of
  the time base's phase is a finding (not reported), an aligner run counter
  is a finding (report 6 where 4 is due), and flips of a synchronizer chain,
  a configuration bit and the payload buffer's head are reported.

Of the unprotected sample only the ``encoder_long`` part ran (seed 8, report
and CRC fields on, one simulation at a time): of 1,393 runs (977 sampled
flops and the 416 bits of the output register) 918 were masked, 209
detected by the frame CRC and 266 confined, with no finding, in 2 min 53 s.
The draw missed the four flops of the packer's report accumulator
(``report_acc_reg``), so each was flipped three times on its own: all 12
changed the report of one frame only, whose CRC held, which is confined.
The whole campaign then ran on commit 9af84ea, whose RTL is that of the
release, as ``make upsets-campaign UPSET_JOBS=6`` on a machine that other
jobs kept at a load average of about 30. Every step passed:

========================================== ====== ======================== ==========
Step (test, seed)                          Runs   Result                   Judged in
========================================== ====== ======================== ==========
whole list (``encoder_long``, 2)           24,834 24,834 reported          654 s
whole list (``threshold_long``, 8)         24,834 24,834 reported          430 s
whole list (``auto_long``, 1)              24,834 24,834 reported          528 s
whole list (``encoder_b_long``, 4)         24,834 24,834 reported          601 s
datapath list (``encoder_long``, 2)        80     35 changed the output    949 s
``commit_live`` (8)                        24     24 reported              312 s
event runs                                 36     36 reported              352 s
event flops                                2,028  2,028 reported           351 s
earlier finding (``threshold_long``, 40)   1      confined                 30 s
unprotected sample (``encoder_long``, 8)   1,393  918 masked, 209          98 s
                                                  detected, 266 confined
unprotected sample (``threshold_long``, 8) 1,393  936 masked, 208          242 s
                                                  detected, 219 confined,
                                                  30 confined by records
========================================== ====== ======================== ==========

"Reported" means counted and reported in the cell's own region bit of the
data frame that the window names, with every other bit of every frame equal
to the model's. Two runs of ``encoder_long`` were reported in two frames,
which a first settle flop's mismatch of two cycles allows when the two cycles
straddle a window's end. No run of the unprotected sample was a finding.
The fixed run of ``u_threshold_sel.partial_reg[43]`` at cycle 118,075 of
``threshold_long`` (seed 40) no longer meets the stimulus of its finding,
since the random draws of the tables changed with the report field.

Version 1.3 was run on commit 3d6ad68 and the later commits of the same RTL
(the merge 301933c), two simulations at a time (``UPSET_JOBS=2``,
``SIM_THREADS=1``) with each step as its own target and ``UPSET_FLOPS_DONE=1``
after one ``make upsets-flops``. The machine ran at a load average of 15 to 20.
The protected list holds 24,714 flops, the frame counters and their capture
registers among them.

================================= ======== ====== ================ ====== ==========
Target (test, seed)               CRC      Flops  detected_counted Others Time
================================= ======== ====== ================ ====== ==========
``upsets-protected UPSET_ALL=1``  bit 16   24,714 24,714           0      23 min 30 s
(``auto_long``, 161)
``upsets-protected UPSET_ALL=1``  off      24,714 24,714           0      23 min 41 s
(``encoder_long``, 1)
``upsets-protected UPSET_ALL=1``  off      24,714 24,714           0      24 min 34 s
(``threshold_long``, 40)
``upsets-protected UPSET_ALL=1``  bit 16   24,714 24,714           0      22 min 49 s
(``encoder_b_long``, 81)
``upsets-event-flops``            as drawn 2,028  2,028            0      20 min 21 s
``upsets-events``                 as drawn 36     36               0      23 min 41 s
``upsets-live`` (``commit_live``, as drawn 24     24               0      20 min 16 s
1)
================================= ======== ====== ================ ====== ==========

The CRC column gives the start of the frame CRC field in the test's table, as
its random draw left it. Every run of the whole lists was corrected and
counted in every unit (18,684 flops of the configuration unit, 3,888 of the
aligner, 1,236 of the time base, 882 of the payload buffer and 24 of the
packer), so no run is listed. The event-handling registers took the groups
and tests of the table in "Event-handling registers", with the tables that
each test draws, in 18 simulations. No batch had an output event, so none
was run again alone. The 36 runs inside events hit every row of the table in
"Runs inside events" (sample seed 1), the training count among them, and all
36 were corrected and counted with every frame and checked I2C read right. So
were the 24 single runs in ``commit_live`` (19 flops of the configuration
unit, 3 of the aligner, 1 of the payload buffer and 1 of the time base).

``make upsets-unprotected`` ran the flop of the earlier finding alone at its
cycle (confined by frames, as before) and the sample with every bit of the
output register in ``encoder_long`` (seed 3, CRC at bit 16 of 4 links) and
``threshold_long`` (seed 44, CRC at bit 192 of 7 links):

======================= ================ ===== ====== ======== ======== ======= ======== =====
Test (seed)             Flops            Runs  masked detected confined records findings error
======================= ================ ===== ====== ======== ======== ======= ======== =====
``encoder_long`` (3)    sample           977   919    0        58       0       0        0
\                       output register  416   39     115      262      0       0        0
``threshold_long`` (44) sample           977   897    0        29       51      0        0
\                       output register  416   37     204      175      0       0        0
======================= ================ ===== ====== ======== ======== ======= ======== =====

The draw of 1,000 took 23 bits of the output register, which run as output
register flips, so 977 remain in the sample. Every flip of the output register
that changed a word in an enabled link was detected, with the frame's CRC
failing in every wrong frame. Flips in links from OUT_LINKS up (bits 128 to 415 in
``encoder_long``, 224 to 415 in ``threshold_long``) change idle words, which
the CRC does not cover, and are confined to their own frame. A flip in the
cycle before the register loads the next frame is masked, about one in
thirteen. No sampled flop gave a detected run, because every other register
lies ahead of the CRC stage and its frames carry a CRC that holds. In
``encoder_long`` the sample passed in 5 min 28 s. In ``threshold_long`` many
flips move the record stream, so every later window of their simulation is
spoiled. After the 8 rounds that the target then gave, 8 injections had no
verdict, which failed the target (25 min 46 s). The runner was called again
with the same options and ``--reuse --rounds 16``, which judged the finished
simulations from their logs and the 8 injections in a ninth round (one
simulation, 55 s): 7 masked and 1 confined, so the table above passes with
every run judged. The target now gives 16 rounds (``UPSET_DATAPATH_ROUNDS``).
The 51 runs confined by records come from the aligner's word registers, the
calibration's collect and energy registers, the selector and the buffer.

The check of the ten flops of ``upset_datapath.txt`` (``make
upsets-datapath``) was not run on version 1.3.

On commit 05c27dc (the automatic mode choice) we took the
whole list of 24,264 flops in ``auto_long`` (seed 161), which runs 20,000
crossings in mode 6 with AUTO_MAX_CELLS 22. About half of its frames carry the
crossing's own record and half the latents, so the choice, the record bypass
of the payload buffer and the packer's record frames all run while the flops
are flipped. Before the campaign the test passed unmutated (``make
top-auto_long TOP_SEED=161``). The 15 simulations of up to 1,673 injections
took 18 min 43 s of wall time, three at a time, at a load average of 27 to 40
(153 to 342 s each):

================ ======= ================ ====== ========
Unit             Flops   detected_counted Others Share
================ ======= ================ ====== ========
u_cfg_rad        18,234  18,234           0      100.00%
u_link_aligner   3,888   3,888            0      100.00%
u_time_base      1,236   1,236            0      100.00%
u_payload_buffer 882     882              0      100.00%
u_packer         24      24               0      100.00%
total            24,264  24,264           0      100.00%
================ ======= ================ ====== ========

By cell kind, 17,607 flops of mt_dice_bit and 6,657 of mt_tmr_reg. Every
run was corrected and counted, no frame differed from the model, and no
injection had to be judged again, so none is listed.

The same 24,264 flops in ``encoder_long`` (seed 1, ``make upsets UPSET_ALL=1``,
its first step) gave the same result, 24,264 of 24,264 corrected and counted,
in 15 simulations of up to 1,672 injections that took 12 min 27 s, three at a
time (113 to 187 s each). The whole lists in ``threshold_long`` and
``encoder_b_long`` were not run on this RTL.

On earlier RTL, the whole list in ``encoder_long`` with seed 1:

================ ======= ================ ====== ========
Unit             Flops   detected_counted Others Share
================ ======= ================ ====== ========
u_cfg_rad        18,186  18,186           0      100.00%
u_link_aligner   3,780   3,780            0      100.00%
u_time_base      1,236   1,236            0      100.00%
u_payload_buffer 834     834              0      100.00%
u_packer         24      24               0      100.00%
total            24,060  24,060           0      100.00%
================ ======= ================ ====== ========

Every run was corrected and counted, and no frame differed from the model.
No injection had to be judged again. The whole list in ``threshold_long``
(seed 1), where the payload buffer carries real records, gave the same
counts. In the unprotected list, 23 of the 80 runs gave wrong words: all 16 of
the packer's output register (seen in the words held after the strobe), and 7
of the tag, payload, reciprocal and dense-layer registers (seen in the frame
at the strobe). The other 57 left every output right, because a datapath
register only matters in the cycles where its value is used. In
``threshold_long`` 18 of the 80 gave wrong words.

On the RTL of commit 6bfcf09, unchanged since
encoder topology B (commit 50c21ca), ``make upsets UPSET_ALL=1`` took the
whole list again in ``encoder_long`` with seed 1. It has 24,228 flops now
(the topology bits of the conv and dense groups, the payload buffer's voted
write row and the I2C target's filter seed are the new ones), and took 55
minutes of wall time, two simulations at a time, at a load average of 27 to
41:

================ ======= ================ ====== ========
Unit             Flops   detected_counted Others Share
================ ======= ================ ====== ========
u_cfg_rad        18,198  18,198           0      100.00%
u_link_aligner   3,888   3,888            0      100.00%
u_time_base      1,236   1,236            0      100.00%
u_payload_buffer 882     882              0      100.00%
u_packer         24      24               0      100.00%
total            24,228  24,228           0      100.00%
================ ======= ================ ====== ========

By cell kind, 17,571 flops of mt_dice_bit and 6,657 of mt_tmr_reg. Every
run was corrected and counted, and no frame differed from the model.

The next step of ``make upsets``, the check that flips of the ten
unprotected flops of ``dv/tests/cases/upset_datapath.txt`` are seen at the
outputs, failed on the runner of commit b936ce0: each of its simulations
judged only the injections up to the first one that spoiled a frame, so after
three rounds 3 of the 80 injections had a verdict and 77 had none. With one
injection per simulation (commit fbc962c, same RTL), all 80 had a verdict,
in 23 min 23 s of wall time, two simulations at a time, at a load average of
12 to 15. Twenty-three propagated: all 16 of ``u_packer.link_data_reg``, 2
of ``tag_reg[1]``, 1 each of ``payload_reg[3]``, ``payload_reg[40]`` and
``u_normalizer.recip_reg[6]``, and 2 of ``u_dense_quant.kept_reg[2]``. The
other 57 were masked, the same counts as on the earlier RTL.
``sum_code_reg[2]``, ``sum_reg[10]`` and ``cut_reg[40]`` changed no output
at any of their 8 crossings. Before that change ``make upsets`` stopped
at this step, so its later steps were run on their own, with the
same commands. The 24 single runs in ``commit_live`` (seed 1, sample seed 1)
were all corrected and counted (18 flops of the configuration unit, 4 of the
aligner, 1 of the payload buffer, 1 of the time base), with every frame and
I2C read right, and so were the 36 runs inside events of ``make
upsets-events``. The whole list in ``threshold_long`` and
``encoder_b_long`` was not run on this RTL: both were started and
stopped unfinished to leave the machine to the CI measurement. On the same
RTL (commit 50c21ca) the 33 copy flops added since the earlier whole-list
runs were each flipped once in ``encoder_long``, ``threshold_long`` and
``encoder_b_long`` (99 of 99 corrected and counted), and 300 sampled
unprotected flops of the conv and dense engines in ``encoder_b_long`` gave
259 masked runs and 41 confined to their crossing and the next. On commit
fbc962c the whole ``make upsets`` (the default sample, two simulations at a
time) passed every step after listing the flops, in 1 h 40 min of wall time
at a load average of 20 to 41: 300 of 300 sampled flops corrected and
counted (48 s), this step with the verdicts above (37 min 55 s), 24 of 24 in
``commit_live`` (22 min), 36 of 36 inside events (19 min), 2,028 of 2,028
runs of every flop of the event-handling registers (12 min), and in 8 min
the flop of the earlier finding (confined) and the unprotected sample, with
921 masked and 79 confined in ``encoder_long``, 901 masked, 87 confined and
12 confined by records in ``threshold_long``, and no finding.

Two hundred single runs in ``commit_live`` (seed 1, sample seed 2) were all
corrected and counted as well, with every frame and every I2C read right. Of
their injection cycles, 171 fell inside an I2C transfer (within one byte time
of a byte of the stimulus).

The aligner's captured-word valid bits (12 mt_tmr_reg of 3 bits, 108 copy
flops) joined the block after the whole-list runs above. Their flops were
injected on their own, in ``encoder_long`` with seed 1, 54 injections to a
simulation, with the list of ``make upsets-flops`` cut to the lines of
``u_captured_valid``::

   (head -1 build/upsets/flops.txt; grep u_captured_valid build/upsets/flops.txt) > build/upsets/valid_flops.txt
   python3 dv/upset/run_upsets.py --test encoder_long --seed 1 --jobs 2 --list build/upsets/valid_flops.txt \
     --per-sim 54 --build build/upsets/valid --out build/upsets/valid.tsv --sim-cmd ... --sim-dut-opts ...

with the simulator command and start-state options of the Makefile's
``UPSET_RUN``. All 108 were corrected and counted, with no wrong frame.

On commit 05c27dc ``make upsets-event-flops UPSET_JOBS=3``
(``UPSET_SAMPLE_SEED`` = 1) gave 2,028 of 2,028 runs corrected and counted,
with every frame and every I2C read right, in every group and test. The 18
simulations took 13 min 28 s, at a load average near 30, and no batch had to
be run again alone. Of the commits that took injections, seven of
``mode_changes`` and three of ``threshold_mode_switch`` go into, between or
out of modes 6 and 7, so the commit machine and the payload buffer were
flipped there as well. The other events ran in the encoder and threshold-sum
modes only.

Before that, the flops of the event-handling registers ran with ``make
upsets-event-flops UPSET_JOBS=2`` on the RTL of commit 2b07b30 (the main line at the time, before
the payload buffer's later changes), with ``UPSET_SAMPLE_SEED`` = 1. The
machine ran at a load average of 30 to 42 on its 8 cores, a simulation of
110,000 to 350,000 cycles took 2.5 to 16 minutes, and the 20 simulations took
94 minutes in all:

========================= ===== ================ ====== ======= ===========
Group                     Runs  detected_counted Others Share   Simulations
========================= ===== ================ ====== ======= ===========
training count, encoder   24    24               0      100.00% 2
training count, threshold 24    24               0      100.00% 3
payload buffer            357   357              0      100.00% 3
commit machine            285   285              0      100.00% 2
time base                 300   300              0      100.00% 4
aligner, link loss        432   432              0      100.00% 2
training flags            174   174              0      100.00% 1
aligner, relock           432   432              0      100.00% 3
total                     2,028 2,028            0      100.00% 20
========================= ===== ================ ====== ======= ===========

The training count ran 24 injections in ``train_count_edges`` (encoder mode)
and 24 in ``threshold_train_commits`` (threshold-sum mode), each judged alone,
so every copy flop of every bit of ``u_train_left`` was flipped once in each
mode while training frames were owed. All 2,028 runs were corrected and
counted, with every frame and every I2C read right. No batch had an output
event, so none had to be run again alone, and 1,980 runs were judged in
batches and 48 alone. With no failure in 2,028 runs, the failing share of a
flip in these registers inside these events lies below 0.15% (95%
confidence), so these runs meet the 99.5% target on their own. The flops are
every flop of the chosen registers and the cycles are drawn inside the
events, so the figure covers those registers in those events and not the
block as a whole. The 27 copy flops of the buffer's ``u_cap`` were among them,
8 inside the commits of ``threshold_shrink_p``. ``event_flops_runs.tsv`` in
``$(BUILD)/upsets`` lists every run by class, with its flop, cycle and event.

Note that no output link reset, relock or fast command other than the
crossing reset at the wrap falls inside an injection window of these runs. The
runs inside events (``make upsets-events``, sample seed 1) cover them:

================================ ============== ============== ==== ================
Test                             Event          Flops          Runs detected_counted
================================ ============== ============== ==== ================
``relock``                       relock         time base      6    6
``crossing_reset_off_wrap``      crossing reset time base      4    4
\                                commit         commit machine 2    2
``out_link_reset``               training       training count 3    3
\                                commit         commit machine 3    3
``threshold_out_link_reset``     training       training count 2    2
\                                training       payload buffer 4    4
``link_loss``                    lock change    link aligner   6    6
``threshold_shrink_p``           commit         payload buffer 3    3
\                                commit         commit machine 3    3
total                                                          36   36
================================ ============== ============== ==== ================

All 36 were corrected and counted, with every frame and every checked I2C read
right (100%, target 99.5%), so no run is listed. The draw is thin in places:
the five training-count runs all hit the time base's training line (174 of the
group's 198 flops) and none the packer's ``u_train_left``, and five of the six
link-loss runs hit the run counters. The 36 runs took 27 min 27 s
at three simulations at a time, on a machine that other jobs kept busy. No
injection of any kind gave a flagged wrong frame, so no test checks that
class.

On commit 05c27dc the unprotected list held 24,424 flops,
among them the datapath of the automatic modes: the payload buffer's
whole-record registers (``payload_reg``, ``record_reg`` and
``record_cut_reg``), the selector's cell count (``cells_reg``) and the
packer's record frames. ``make upsets-unprotected`` (sample seed 1) took 11 min
50 s, three simulations at a time, at a load average near 33. We ran the same
1,000 flops in ``auto_long`` (seed 161) as well, 12 crossings apart and 334 to
a simulation, judged by frames only, because the automatic modes queue no
record. A second list in ``auto_long`` aims at the new datapath. It holds the
8 flops of ``record_reg``, ``record_cut_reg`` and ``cells_reg``, and 492 drawn
with seed 1 from the buffer's ``payload_reg`` (407 flops) and every flop of
the packer (2,947). Both lists ran through the runner's ``--datapath`` option
with the settings of the encoder sample (``--test auto_long --seed 161
--spacing 12 --per-sim 334 --rounds 8``), the first with ``--list
$(BUILD)/upsets/unprotected.txt --sample 1000 --sample-seed 1``, and took 5 to
6 minutes side by side:

========================= ======================= ===== ====== ======== ======= ======== =====
Test (seed)               Flops                   Runs  masked confined records findings error
========================= ======================= ===== ====== ======== ======= ======== =====
``encoder_long`` (1)      sample of 1,000         1,000 922    78       0       0        0
``threshold_long`` (40)   sample of 1,000         1,000 895    87       18      0        0
``auto_long`` (161)       sample of 1,000         1,000 909    91       0       0        0
``auto_long`` (161)       automatic-mode datapath 500   422    78       0       0        0
========================= ======================= ===== ====== ======== ======= ======== =====

Every wrong word lay in its allowed frames. In ``auto_long`` 90 of the 91
sampled runs spoiled one frame, and a flip of an aligner's word register
(``u_link_aligner.g_link[3].u_lock.cur_reg[7]``) spoiled the frames of the
crossing in flight and the next. In the second list every run with wrong
words spoiled one frame: 53 flips of the packer's ``link_data_reg``, 24 of its
placement, payload and cover registers, and the flip of the buffer's
``record_reg``. The 60 flips of the buffer's ``payload_reg``, the one of
``record_cut_reg`` and the six of ``cells_reg`` changed no frame, so the
flagged cut of a record whose length was upset has not been reached by an
upset here. In ``encoder_long`` 74 of the 78 runs spoiled one frame and 4
spoiled two. In ``threshold_long`` 18 runs are confined by records and not
by frames (9 of the aligner, 5 of the selector, 3 of the calibration and 1 of
the buffer's ``append_row_reg``), and 201 injections were judged again in two
more rounds. The flop of the earlier finding, alone at its cycle, now spoils
only the frames at cycles 118,100 and 118,113, so it is confined by frames.
With no finding in 3,500 runs, the share of unprotected flips that break the
rule lies below 0.09% (95% confidence) for these tests.

On earlier RTL, the unprotected sample (``make upsets-unprotected``, sample
seed 1), the same 1,000 flops in both tests:

======================= ===== ====== ======== ======= ======== =====
Test (seed)             Runs  masked confined records findings error
======================= ===== ====== ======== ======= ======== =====
``encoder_long`` (1)    1,000 912    88       0       0        0
``threshold_long`` (40) 1,000 920    69       11      0        0
======================= ===== ====== ======== ======= ======== =====

In the encoder mode every wrong word lay in its allowed frames. Of the 88
runs, 87 spoiled one frame and one spoiled two. Flops of the best-choice,
super-trigger-cell, threshold-sum and buffer units changed nothing there,
since those units are idle in that mode.

In the threshold-sum mode 11 runs are confined by records and not by
frames, and none is a finding. Three flips of the aligner's word registers
(``prev_reg``) spoil 2 to 21 frames. In each, the records of one or two
crossings change, and every later record of the window arrives intact at a
new position, with matching record pointers. The other eight spoil a single
frame several crossings on, where the flipped record leaves
(``u_unpack_calib.collect_reg`` three times, ``part_carry_reg`` of the
calibration, ``slide_code_reg``, ``packed_code_reg`` and ``partial_reg`` of
the selector, and ``u_record_cut.cut_record_reg``). The 42 injections that
followed a window with wrong words at its end were judged again in a second
simulation.

The flop of the earlier finding, run alone at its cycle by the same target
(``u_threshold_sel.partial_reg[43]`` at cycle 118,075, 180 crossings), is
confined by records. It spoils the frames at cycles 118,113 to 118,139 only.

Earlier findings
~~~~~~~~~~~~~~~~

A run of the threshold-sum sample before the selector bounded its count had
two findings, and both came from one flip. After a flip of
``u_threshold_sel.partial_reg[43]`` at cycle 118,075, the prefix count of
cell 7 on an empty crossing held two unselected cells too many, so 48 minus
the unselected cells underflowed to a cell count of 62. The record of crossing
1946 then had 503 bits. The payload buffer adds the record length to its tail
offset in 9 bits and counts the rows to write in 3 bits, which is enough for
405 bits. With a tail offset of 9 or more both wrap, the write pointer falls
512 bits behind the data that the occupancy counts, and frames that take
queued bits from the RAM read rows that were not written. The place of the
record of crossing 1947 held stale bits of crossing 1424, for example.

The second finding was the same fault seen later. Run alone at its cycle and
judged over 180 crossings, the ``partial_reg[43]`` flip also spoils 24 frames
from cycle 119,972 to 120,479, where records ran on through the RAM again. In
the shared simulation these frames fell into the window of
``u_conv_engine.activation_reg[10]``, six injections on, because the windows
in between ended without wrong words and nothing made the runner judge the
later injections again. Alone at cycle 119,923 that flip is masked, as it
should be in a unit that threshold-sum frames do not use. So the design was
wrong in the first case, and the campaign charged the second to the wrong
flop.

The selector now carries the count and the map in two chains. It writes the
map's population count into the record and the count chain's count as the
record's length, and the payload buffer takes at most 48 cells and never more
than the record's count or length give, and flags a record whose two disagree
(Mountaintop-CONC microarchitecture, "Threshold-sum selector" and "Payload
buffer"). The runner now judges every later injection of a simulation again
once a window is a finding, propagated or a hang. The selector's unit
testbench flips ``partial_reg[43]`` on an empty crossing and bit 3 of the
count in the prefix stage and in the output register on a full crossing, and
sets one clear bit in seven more registers of the two chains, once each. The
records of those crossings and the next must never take more cells than the
crossing selects, and every other record must be exact. The selector before
the chains were split fails four of the seven cases whose registers it has,
among them the
``partial_reg[43]`` flip, whose count of 62 its bound of 48 had turned into a
405-bit record for an empty crossing.

Wall times of the new parts, on a machine that other jobs kept busy (load 35
to 50 on 8 cores):

================================================ ========== =============
Run                                              Injections Time
================================================ ========== =============
``make upsets-events`` (36 runs)                 36         27 min 27 s
unprotected sample in ``encoder_long``           1,000      3 min 56 s
earlier finding alone in ``threshold_long``      1          5 min 0 s
unprotected sample in ``threshold_long``         1,000      38 min 8 s
================================================ ========== =============

The encoder sample ran two simulations at a time, and the two threshold-sum
runs one at a time at a load of about 48, where the target runs three. The
threshold-sum sample had taken 11 min 45 s at three at a time before.

Record length upsets
~~~~~~~~~~~~~~~~~~~~

A flip that makes a record longer matters most when the payload buffer is
nearly full, because the extra bits then take the room of a later record.
The sampled campaign never met that case, so the top-level test
``record_length_upset`` sets it up on purpose. It runs in the threshold-sum
mode with every link enabled and the gains and thresholds at their reset
values, with P drawn from 100 bits up (103 at MAX_LINKS 4). The cell source
puts every cell of the first k links above threshold and the others below,
so each record is 69 + 28 k bits, and the test follows the queue of the
Interface specification ("The stream and its frames") to choose k crossing
by crossing. The plan never cuts a record.

Each injection gets a stretch of crossings of its own:

1. Records that just fit, until the queue stays within 27 bits of
   BUF_DEPTH x P, and BUF_DEPTH + 3 more of them.
2. An empty record n, whose count or map bit is flipped.
3. Record n + 1, the smallest that leaves record n + 2 at most 432 bits of
   room, then BUF_DEPTH + 4 records that just fit again. Every later record
   of the stretch therefore has less than 28 bits to spare, so a record n
   that comes out 7 bits or more longer cuts one unless records n and n + 1
   make up for it.
4. Empty records until the queue has drained, also for a block queue of up
   to two full records more than the model's.

The flip is made as in the campaign (the whole register forced to its
value with one bit inverted, 0.1 ns after the falling edge, released 0.8 ns
later). The cycle is the one in which the register hands record n on to the
next stage, counted from the strobe of crossing n:

============================== ================== =====
Register (``u_threshold_sel``) Bits               Cycle
============================== ================== =====
``count_reg``                  0 to 5             46
``half_count_reg``             0 to 5             47
``packed_count_reg``           0 to 5             53
``record_reg`` (count field)   12 to 17           59
``map_reg``                    one, from the seed 26
============================== ================== =====

These are 25 injections. Each register must hold 0 when it is flipped, since
record n is empty. The selector's bound checker is turned off from the flip
for four slots, because the two records that the flip may spoil need not
meet its record checks (count against map, length from the count, zero bits
above the length).

The scoreboard leaves frames n and n + 1 to the test, and the payload and
record pointer of the later frames up to the end of the drain. It still
checks every other field of those frames, the truncation flag among them. The
test reads the model's stream from the expected frames and the block's from
its own frames, from a record pointer before the upset. It takes the shift of
the later records from the first record pointer after frame n + 2 that names
a record of crossing n + 2 or later, and then requires:

* every record but n and n + 1 equal to the model's bit for bit, the earlier
  ones in place and the later ones at the shift;
* the record pointer of every frame from n on at the first record start of
  the shifted stream, where a start between records n and n + 2 is taken as
  record n + 1;
* no payload bit set past the end of the block's queue;
* the truncation flag of every frame from n + 1 on equal to the model's;
* record n equal to the model's empty record with its own truncation bit
  set, the truncation flag in frame n, and a shift of 0.

The last rule follows the payload buffer's check of version 1.5. Every one
of the 25 flips leaves record n with a map count, count field and length
that disagree (a count chain flip changes the length alone, a count field
flip the field alone and a map flip the map and, through the selector's own
count of it, the field, but not the length). The buffer must then cut the
record to the smallest of the three, which is no cells, and flag it and its
frame even though no cell is lost. An empty record cannot get shorter, so
nothing after it may move. Before version 1.5 the test accepted any record n
and any shift, as long as the later records arrived intact.

Both cases were run on the RTL of commit 2b07b30, from before the selector
checked its count against the map, and on the RTL of commits 84776b1 and
df51db3, which take the smaller of the two counts in the selector and in the
payload buffer (``dv/run_top_test.py --all --only record_length_upset``, two
at a time). The deliberate test bug ``record_count_unchecked`` (see
"Deliberate test bugs") was run on the later RTL with its own runner:

=========================== ======= ================ ================ ======
RTL                         Case    Flips that       Flips that cut a Result
                                    changed records  later record
=========================== ======= ================ ================ ======
2b07b30                     seed 78 25 of 25         25 of 25         fail
\                           seed 79 25 of 25         25 of 25         fail
84776b1, df51db3            seed 78 0 of 25          0 of 25          pass
\                           seed 79 0 of 25          0 of 25          pass
``record_count_unchecked``  seed 78 18 of 25         18 of 25         fail
=========================== ======= ================ ================ ======

On the earlier RTL every flip lengthens record n by 7 bits for each cell it
adds, as far as the room allows: up to 77 bits at the defaults (P = 204,
seed 78) and up to 49 bits at MAX_LINKS 4 and BUF_DEPTH 4 (P = 103, seed
79), where the buffer cut record n itself to the room it had. Every flip then
cut a later record, and set the truncation flag of 1 to 4 later frames that
the model leaves clear. The map bit lengthens the record by 7 bits too,
because the count was taken from the same register.

On the later RTL no flip changes any record, so both cases pass with all 42
(seed 78) and 45 (seed 79) later records of every injection equal to the
model's. With the deliberate test bug, the 18 flips of the three count
registers lengthen record n as before and cut later records, while the
flips of the record's count field and of the map are still absorbed by the
payload buffer and by the map chain. Each case took 2.5 to 5.5 minutes of wall
time and 2 to 2.9 CPU minutes at a load of 35 to 40 on 8 cores.

With the rule of version 1.5 in the test, seed 78 passed on the RTL of commit
55efdcb in the simulator: each of the 25 flips gave the empty record with its
own truncation bit and the flag in frame n, and no later record moved. It took
5 min 53 s of wall time at a load of about 45. Seed 79 was not run.

The test covers flips that set a bit of an empty record. A flip that clears
a bit shortens a record, which can let a later record fit that the model
cuts. The plan never fills the queue to a cut, so that case is not tried.
Before version 1.5 a flip made in a cycle where the register no longer held
the record was masked, and the test could not tell it from a flip that the
design absorbs. Now such a flip leaves record n without its truncation bit
and fails the test.
The earlier RTL and the deliberate test bug show that the cycles are right
for the count registers, and the earlier RTL for the count field and the
map. The registers that the later RTL adds (the count chain's own copy of
the map, the map's population count and the registered length) are not
flipped, because the test must also build on the earlier RTL.

Count and map that disagree
~~~~~~~~~~~~~~~~~~~~~~~~~~~

A flip that clears a count bit, or a flip in the map chain, leaves a record
whose count and map disagree. The Interface specification ("Radiation
hardening") cuts such a record to the smaller of the two, keeps that many of
its map's set bits from the lowest address up, and sets its own truncation
flag and that of its crossing's frame. The top-level test
``record_count_map_flag`` checks this rule. It brings the block up and flips
the registers as ``record_length_upset`` does, but the queue is empty ahead
of the flipped record, so that record is never cut for room and a flag on it
can only come from the disagreement.

Each injection gets a stretch of crossings of its own:

1. Empty records until the frame of the next crossing takes the whole queue,
   and two more, so that frame n - 1 starts with record n - 2 at bit 0.
2. Record n, with a chosen set of cells above threshold. The cell source
   takes a mask of the cells it may draw above threshold for this.
3. Four records of a random number of cells, each within the room left.
4. Empty records until the frame after them takes the whole queue.

There are 26 injections, each in a different crossing:

============================== ================================================ =====
Register (``u_threshold_sel``) Flip                                             Cycle
============================== ================================================ =====
``count_reg``                  bit 0 to 5 cleared, in a count that has it set   46
``half_count_reg``             bit 0 to 5 cleared, in a count that has it set   47
``packed_count_reg``           bit 0 to 5 cleared, in a count that has it set   53
``record_reg`` (count field)   bit 0 to 5 cleared, in a count that has it set   59
``map_reg``                    one bit set, of a cell below threshold           26
``map_reg``                    one bit cleared, of a selected cell              26
============================== ================================================ =====

Counts are drawn from 1 to 47, so record n (at most 398 bits) fits the empty
buffer at every build, where BUF_DEPTH x P is 400 bits or more. The register
must hold record n's count, or its map, when it is flipped.

The test reads the model's stream and the block's from their frames, from
frame n - 1 on, and follows the records by their counts. A frame never
carries the record of its own crossing or a later one, so the rest of its
payload must be zero. For record n it then requires:

* a count equal to the population count of its map,
* exactly the cut of the rule, so the smaller of the count and the map after
  the flip, with the map kept from the lowest address up (each flip changes
  only one of the three values that the payload buffer compares, or the map
  and the count field together, so this is also the smallest of the three),
* the record of crossing n + 1 starting where that count ends,
* its own truncation flag (record bit 18) and the truncation flag of frame n
  set.

Every other record, n + 1 among them since version 1.5, must equal the
model's bit for bit, the earlier ones in place and the later ones at the
shift that record n's cut gives, and every record pointer must give the first record start of the
block's stream in its frame. The scoreboard leaves frames n and n + 1 to the
test, and the payload and record pointer of the later frames of the stretch.
It still checks their truncation flags, which must stay clear. A record that
leaves without either flag fails the test with the message ``check count and
map disagree without a flag``. The deliberate test bug
``count_map_unflagged``, which drops the flag of such a record, must fail the
test with that message.

Both cases were run in the simulator on the RTL of commit de0319b, from
before the rule, and on the RTL of commit 7b0842c, which follows it. The
deliberate test bug ran on the later RTL with its own runner:

=========================== ======= ========= ========== ======
RTL                         Case    Crossings Injections Result
                                              flagged
=========================== ======= ========= ========== ======
de0319b                     seed 81 242       0 of 26    fail
\                           seed 82 403       0 of 26    fail
7b0842c                     seed 81 242       26 of 26   pass
\                           seed 82 403       26 of 26   pass
``count_map_unflagged``     seed 81 242       0 of 26    fail
=========================== ======= ========= ========== ======

Seed 82 runs at MAX_LINKS 4, ACC_W 14 and BUF_DEPTH 4 (P = 103), and seed 81
at the defaults (P = 194). On the earlier RTL every record n already comes
out as the rule cuts it, with a count that matches its map and every later
record equal to the model's, because the payload buffer clears the map past
the count it keeps (Mountaintop-CONC microarchitecture, "Payload buffer").
Only the two flags are missing, so each case fails with 26 mismatches, one
for each injection, and no other. Seed 81 gave the same 26 mismatches in
Verilator. On the later RTL every record n carries the same cells as on the
earlier one, now with both flags, and every later record is again equal to
the model's. Each run took 1 to 3 minutes of wall time in the simulator at a
load of 13 to 20 on 8 cores, and the Verilator run 13 minutes with its build.
With record n + 1 held to the model's as well, seed 81 passed on the RTL of
commit 55efdcb in the simulator, 26 of 26 flips flagged, in 3 min 38 s at a
load of about 45. Seed 82 was not run.

Map flips checked by the model
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The payload buffer counts the map of every record it receives in the
threshold-sum mode and cuts a record whose map count, count field and length
do not all agree to the smallest of the three, with both flags (Interface
specification, "Radiation hardening"). Unlike the two cases above, the model
knows of these flips. The testbench writes a ``record_map C BIT`` record for
each, where C is the cycle of the token's start, and the model cuts the
record as the buffer must. The scoreboard then checks every frame, with no
mask.

``threshold_map_flip`` brings the block up as ``record_count_map_flag`` does
and flips one map bit of ``u_threshold_sel.record_reg`` at ``MT_TP_RECORD``,
after the count and the length were taken from the map. There are six flips:

* four with the queue empty ahead of the record, two setting a bit and two
  clearing one;
* two with the queue filled to within one cell of BUF_DEPTH x P, where the
  flipped record itself fills it, one setting a bit and one clearing one.

A set bit is drawn below the highest selected cell where there is room, so
that the map kept from the lowest address up changes as well as the flags. A
cleared bit drops a cell, so the record comes out 7 bits shorter and every
later record moves.

Seed 211 passed in the team's simulator on the RTL of the merge of the payload
buffer's record check, with 2,312 frames checked and six records and frames
flagged. ``record_count_map_flag`` seed 81, ``record_length_upset`` seed 78
and ``auto_upset_map`` seed 134 passed on the same RTL with their own checks
unchanged. The case was not run on the RTL from before the check.

Record upsets of the automatic modes
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

In modes 6 and 7 the choice and the record of a frame are datapath, and an
upset there may spoil the frame of its own crossing only. Two cases must
still reach the back end flagged, with the record cut to no cells (Interface
specification, "Radiation hardening"): a record whose count, the population
count of its map, and length disagree, and a record longer than P. The mode
field codes of each mode also differ in two bits, so one flipped bit gives a
code that the mode never sends. Four cases flip the registers where the
choice and the packer take them, and judge the frame against the
specification, since the model knows nothing of upsets:

======================= ================================ ================== =====
Test                    Flip                             Register           Cycle
======================= ================================ ================== =====
auto_upset_disagree     a bit of the record's length     ``length_reg``     59
auto_upset_map          a map bit set (a cell below      ``record_reg``     59
                        threshold) or cleared (a
                        selected cell)
auto_upset_long         a set bit of the count chain's   ``cells_reg``      59
                        count of a crossing one cell
                        above the limit, so the choice
                        sends a record longer than P
auto_upset_mode_field   each of the three bits of the    ``u_packer.``      60
                        mode value, in a record and in a ``mode_value``
                        latents frame
======================= ================================ ================== =====

The first three registers belong to ``u_threshold_sel`` and are loaded at the
end of token position 58, and the flip is made as in the other record
upsets, in the cycle given. The mode value is combinational, so its flip is
held across the edge that ends position 60 and the value from before it is
forced back before the release, since a variable keeps a forced value until
its logic runs again. Each case runs both automatic modes with the same
table, the second entered by a commit of MODE alone, with P exactly the
longest record of the limit (2 to 10 cells). Every injection meets a crossing
of its own, with three crossings of occupancy next to the limit before it.

The scoreboard leaves frame n to the test and checks every other frame, so
an upset that reached the next frame would fail there. The test first checks
that the model's frame n has the choice that the plan gives. In the first
three cases frame n must be a record frame whose record keeps its crossing
number and its link and strobe bits, has count 0, its own truncation bit
(record bit 18) set, an empty map and zeros from bit 69 up, with the
frame's truncation flag set. In the last the mode field must be a code that the mode
never sends (0 and 6 in mode 6, 5 and 6 in mode 7). The messages
``record not cut to no cells`` and ``without the truncation flag`` are those
that the deliberate test bugs ``auto_disagree_uncut`` and
``auto_cut_unflagged`` must bring out.

On the RTL of commit c1da57e, in the team's simulator:

===================== ==== ========== ========================================== ======
Test                  Seed Injections Result                                     Wall
                                                                                 time
===================== ==== ========== ========================================== ======
auto_upset_disagree   131  10         pass, every record cut to no cells and     58 s
                                      flagged
auto_upset_long       132  12         pass, every record cut to no cells and     39 s
                                      flagged
auto_upset_mode_field 133  12         pass, fields 7, 4 and 2 for the record     36 s
                                      frames, 1, 2 and 4 for mode 6's latents
                                      and 4, 7 and 1 for mode 7's
auto_upset_map        134  12         fail, none of the 12 records cut or        55 s
                                      flagged
===================== ==== ========== ========================================== ======

``auto_upset_map`` fails on this RTL. After a map bit of ``record_reg`` is
set or cleared, the frame carries the record with its count field as the
selector wrote it and the flipped map, whose population count no longer
gives its length, and neither truncation flag is set. For example, at seed
134 crossing 3288 in mode 6 (limit 2) selects one cell, bit 42 of the map is
set, and the frame carries count 1 with two map bits set and no flag. The
block does cut a record whose count field is flipped instead (tried by hand
on the same RTL, six flips, each cut and flagged), so it compares the count
field with the length, where the specification compares the map's
population count. The case stays in the list until the design follows the
specification.

Version 1.3 counts the map again in the payload buffer's bypass
(Mountaintop-CONC microarchitecture, "Payload buffer (mt_payload_buffer)"). On
its RTL ``auto_upset_map`` seed 134 passes, in the team's simulator and in
Verilator, with all 12 flipped records cut to no cells and flagged, and it is
no longer a listed known failure.

Coverage
--------

``make coverage`` measures line and branch coverage of the RTL in Verilator,
together with the functional cover points of the top-level testbench and the
cover properties of topology B in the conv and dense checkers. The
data comes from the runs of ``make test`` itself, which runs every case of
``dv/tests/cases/top_tests.txt`` once, in Verilator, and the unit, block and
aligner testbenches once, in Verilator where they build. Nothing is run a
second time for coverage. The configuration unit's own testbenches
(``tb_mt_cfg_rad`` and ``tb_mt_cfg_rad_modes``, which wraps it) run in the
team's simulator instead, because Verilator does not get through them in
reasonable time (see "Verilator builds"), so the configuration unit is
measured through the top-level tests.

A top-level case runs its first pass (the stimulus) in the team's simulator
and its checking pass in Verilator, built with ``--coverage-line`` and
``--coverage-user`` and compiled at -O2 (``VERILATOR_COVERAGE_OPT``). All
cases at the defaults share that one build. The cases at the small and large
lint sets run both passes in the team's simulator and leave no coverage data
(see "Where the tests run"). The unit
testbenches are built with ``--coverage-line`` only, except
``tb_mt_conv_engine`` and ``tb_mt_dense_quant`` (``COVER_POINT_TESTBENCHES``
of the Makefile), which add ``--coverage-user`` for the cover properties of
their checkers. A run keeps its data only
when it passes. A failed top-level case keeps it as ``coverage.dat.failed``
and a failed testbench as ``<name>.dat.part``, out of the merge.

After a finished ``make test`` (it leaves ``build/coverage/collected``),
``make coverage`` only merges. Without that mark, on a fresh tree for
example, it runs the collection itself: the top-level list and the Verilator
testbenches, without the other tests of ``make test``. Every case of the
list and every Verilator testbench must have left its data file, and a
missing one fails the target before anything is merged. ``verilator_coverage``
merges the files, and ``dv/coverage/report.py`` reads the merged file and
writes the table to ``build/coverage/table.txt`` and every missed line and
branch to ``build/coverage/misses.txt``.

How the figures are counted
~~~~~~~~~~~~~~~~~~~~~~~~~~~

The RTL is the files of ``rtl/mt_conc.f``. ``mt_ram_macro.v`` is the
synthesis wrapper of the RAM macro and is not in that list. Verilator puts a
line point on every block of statements and a branch point on each side of
every ``if``, ``case`` item and ``?:``. Points at the same place in a file add
up over instances, builds and runs, so a branch counts as taken when any
instance took it in any run. A line counts as covered only when every block
that holds it ran. Continuous assignments carry no line point, so the line
figure is about procedural code.

The target is 90% of lines and 90% of branches in every file of the list and
over the whole block, and every cover point of the test plan hit. The report
fails below the target, when a file of the list has no data, when the data
holds a line it cannot read, when it holds no cover points, and when a cover
point was never hit or is missing from the data. A file or cover point that misses the target and cannot
be closed yet is named in ``KNOWN_COVERAGE_MISS`` of the Makefile and in the
README's known issues. The report then prints it as a known miss instead of
failing, and it says so when a listed miss is met again. The block's own
figures can never be listed.

Every coverage build but the cell's own leaves ``mt_dice_bit`` out
(``dv/coverage/hardened_cell_off.vlt``).
With its 5,855 instances the instrumented C++ grew from 163 MB to 221 MB, and
that build did not finish in 25 minutes on a loaded machine. The cell's own testbench
(``tb_mt_dice_bit``) measures it, so its figures come from there.

Exclusions
~~~~~~~~~~

A point that no legal parameter set can reach, or a defensive default, may be
left out of the figures in ``dv/coverage/exclusions.txt``, one line each with
the file, the line, the kind, a piece of the source text and the reason. The
report stops when the text is no longer on that line, or when an exclusion
matches no point. An exclusion is never added to reach the target. Today the
file holds the constant functions of ``mt_packer``, ``mt_cfg_regs`` and
``mt_csa_tree``. They are called only in localparam declarations, so they run
at elaboration, but Verilator still gives their lines points that no
simulation can reach. It also holds the guards of ``mt_ram_1r1w``
against an address past the last row and the bit count guard of
``mt_i2c_target``, which no input from the block's ports can reach.

Cover points
~~~~~~~~~~~~

``dv/tb/top/mt_conc_cover.sv`` holds the cover points as covergroups and binds
itself into ``mt_conc``, so the team's simulator and Verilator build the same
testbench. Frame points are sampled at ``m_link_strobe`` with the packer's
active table, which is the table of that frame.

==================== ========================================================
Covergroup           Bins
==================== ========================================================
cg_frame_mode        a frame in each of the eight modes
cg_mode_change       each of the 56 changes among the eight mode codes, with
                     a link locked
cg_field             each field kind enabled, and each field kind ending at
                     the top of the enabled links (bit 32 OUT_LINKS - 1)
cg_crc               in data frames, the CRC field in a low and in a high
                     half word at each OUT_LINKS from 1 to MAX_LINKS, and the
                     field disabled
cg_table             OUT_LINKS 1 and MAX_LINKS, LATENT_WIDTH 3 to 9 in the
                     encoder mode, BC_N 1 and 16 in the best-choice mode
cg_strobe            a missing, an off-phase and a doubled strobe (a second
                     strobe in a slot that had one at phase 0), a late and
                     an early relock
cg_fast_command      each of the five commands and an invalid word, taken
                     with a token
cg_link              lock and loss on each of the 12 input links. A lock
                     dropped within two crossings of an input link reset is
                     not a loss.
cg_buffer            a record cut, a full buffer, and the three discards: a
                     commit that leaves the mode, a commit that changes the
                     table, and an output link reset in the mode
cg_config            a commit accepted, rejected for its target, rejected by
                     the check and cancelled, a register write held by the
                     commit window, an I2C write, read and refused address,
                     and each upset counter counting
cg_auto_frame        a record frame and a latents frame in mode 6 and in
                     mode 7, by the frame's mode field
cg_auto_limit        occupancies of AUTO_MAX_CELLS - 1, AUTO_MAX_CELLS and
                     AUTO_MAX_CELLS + 1 in mode 6 or 7
cg_auto_upset        a record frame of mode 6 or 7 whose record's count and
                     length disagree, and one whose record is longer than P
cg_frame_count       a frame counted in each of the five frame counters, by
                     the packer's frame_event pulse in S + 4. The pulse of
                     CRC_MISMATCH is a self-check hit.
cg_pattern           at a commit that leaves links on the generator: each
                     PATTERN_LENGTH code 0 to 4, PATTERN_SLIP 0, 1, 2 to 30
                     and 31, PATTERN_HEADER 0 and 1, links on the generator
                     beside enabled links on the deserializer, and all
                     twelve links on the generator
cg_snapshot_trigger  a triggered run of each source with each trigger kind
                     that source can see, and with a manual trigger
cg_snapshot          a finished run with POST 0 and with POST 15, a run
                     ended by a stop, a full ring cut by the stop, an arm
                     refused and a snapshot window read refused
cg_generator         a pattern window read and a write refused, a rise of
                     GEN_ERROR_COUNT after a parity failure and after a
                     crossing reset off the wrap, and a read of it after a
                     missing strobe while links are on the generator
==================== ========================================================

The points of the generator and the snapshot take nothing from inside the
block. A small monitor in ``mt_conc_cover.sv`` decodes every register write
and read at the I2C pins, so a value read is the one the scoreboard compares
with the model, and the pattern commits, the link source's periods and the
pattern memory flips come from the testbench. A triggered run counts for its
kind only when the arm left one cause possible: a single enabled kind and no
manual trigger, or a manual trigger and no kind. A finished run counts for its
POST only when no stop was written, and a stopped run only when
SNAPSHOT_STATUS shows it done without a trigger. A run stopped more than 18
crossings after its arm has filled its ring, so SNAPSHOT_VALID 15 after that
stop shows the cut. A refusal of the pattern window is put down to the window
reads or the writes since PATTERN_STATUS bit 1 last read clear, when only one
of the two happened, and a rise of GEN_ERROR_COUNT to the one cause since the
last read of it. A commit is a cause too, and a flipped memory bit stays one
until a word is written again while the generator is off. A missing strobe
is no prediction failure, because the crossing number runs on and a word
captured without a strobe is never flagged, so its point is a read of
GEN_ERROR_COUNT after one, which the scoreboard then holds to the model's
unchanged count.

Kind 6 of the output frames (a frame that fails the output self-check) is
never hit. Only a flip of the output register fails the self-check, and the
model does not see those flips, so no case can arm that kind and check the
run's status and entries against it. The point stays in the list as a known
miss.

No whole ``make coverage`` has run with these points. A Verilator build of the
top-level testbench with ``--coverage-user`` on commit ae5cf1b ran the cases
that reach them (301 to 308, ``snapshot_truncation`` and both soak tests at
seed 1, all passed), and the report's reading of the merged data hit 32 of the
34 points. The two left were the self-check kind and the missing strobe,
which that commit still counted only on a rise of GEN_ERROR_COUNT. In the
team's simulator, with a copy of ``mt_conc_cover.sv`` that prints every
sample, ``pattern_crossing_reset`` (seed 304) hit the missing strobe as it
now reads.

We count a buffer as full when a record is cut down to no cells, because the
queue then leaves no room beyond an empty record. That happens once the queue
fills with P below 76 bits (an empty record plus one cell).

The points of the automatic modes take each crossing's occupancy from the
selector's count chain (``cells_reg``) and its record and length
(``record_reg``, ``length_reg``) where the choice reads them, at token
position 59, and judge them with the mode field of the frame five cycles
later. Training frames are left out. A record whose map's population count
gives another length than ``length_reg`` counts as a disagreement, and one
whose length exceeds P as a record longer than P, in both cases only when
its frame is a record frame. The active AUTO_MAX_CELLS is not among the
signals the points sample, so they read it off the block's own choices:
within one configuration, a record of k cells and latents of k + 1 cells put
the limit at k, and then the occupancies seen at k - 1 (as a record), k and
k + 1 hit their bins. A record of 48 cells puts it at 48. Every commit
starts a new configuration and the frames of the 128 cycles after it are
left out, and a set of choices that reads as no single limit gives none.

``dv/coverage/report.py`` lists every point of the test plan in
``mt_conc_cover.sv`` as group, point and bin (224 of them), the way it lists
the checkers' points. A listed point missing from the data fails like one
that was never hit, and so does a point in the data that the list lacks.

The points of encoder topology B that sit inside the datapath are cover
properties of ``mt_conv_engine_checker`` and ``mt_dense_quant_checker``. The
same eleven points are in each checker:

================================ =================================================
Cover property                   Hit when
================================ =================================================
``c_low_minus_two`` to           a low Booth digit of -2, -1, 0 or +1 enters the
``c_low_plus_one``               sum stage in topology B
``c_high_minus_two`` to          a high Booth digit of -2, -1, 0, +1 or +2 enters
``c_high_plus_two``              the sum stage in topology B
``c_clamp_below``,               a finished sum lies below or above the signed
``c_clamp_above``                ACC_W range, so the clamp acts
================================ =================================================

The low digit reads bits 1 and 0 of a weight with a zero below them, so it
runs from -2 to +1 and "+2 in the low place" has no point. The clamp points
exist only in builds where a sum can leave the range, which is ACC_W 16 and
below for the conv engine (its tree is 17 bits wide) and ACC_W 15 and below
for the dense layer (16 bits). The top-level cases at the defaults can
therefore reach only the conv clamp. The unit testbenches run instances at
ACC_W 14 and reach both.
The report takes every build that binds the checkers (the top-level build and
the two unit testbenches), adds up the counts of each point, and prints every
point with its count under the top-level ones, as
``mt_conv_engine_checker.c_low_zero`` and so on. A point that never appears
in the data fails like one that was never hit, and so does a cover property
of those checkers that the report does not list.

Verilator merges the cover points of one statement over the iterations of a
generate loop into a single point, so each digit value has a cover statement
of its own. The nine digit statements are written once, as the macro
``MT_BOOTH_DIGIT_COVERS`` of ``dv/checkers/mt_booth_digit.svh``, which each
checker uses on its own low and high digit flags. Verilator files the points
of a macro under the file and line where it is used, so the report still finds
them by checker file and label. A point filed under the shared include fails
the report, since it could belong to either checker. The unit testbenches also count the digits and clamps of their
own stimulus and stop with an error when one is missing, before any coverage
data is written.

Tests added for coverage
~~~~~~~~~~~~~~~~~~~~~~~~

Four top-level tests fill points that the other tests reach only by chance:

================ ===========================================================
Test             What it does
================ ===========================================================
upset_counters   flips one copy of a configuration cell, or of the orbit
                 counter's triplicated register, for one clock edge, and
                 reads UPSET_CONFIG_COUNT and UPSET_CONTROL_COUNT
mode_crosses     walks through all 56 changes among the eight mode codes
                 under traffic, one commit each
threshold_full   sets P to 69 to 75 bits under records of three frames each,
                 so records are cut and the buffer fills (also at
                 MAX_LINKS 4 and BUF_DEPTH 4)
snapshot\_       arms the output frames with the truncation kind in the
truncation       threshold-sum mode, raises the records to about twice P,
                 then stops the run and reads the status and entries back
================ ===========================================================

Each flip of ``upset_counters`` goes to the stimulus file as an upset record
(region 0 for a configuration cell, region 1 for the orbit counter), so the
model counts it like the upset report tests' flips, and a random table with
the report field enabled carries its bit. Each flip is one cycle with a
mismatch, and so one count. The test also flips two cells in two cycles in a row (two counts)
and checks that COUNTER_CLEAR takes each counter back to the model's value.
The forced copy keeps its inverted bit for one edge only, as in the upset
campaign, so the single-upset assertions of the bound checkers stay on.

A failed case keeps its data as ``coverage.dat.failed``, out of the merge, so
the figures come from passing runs only.

Results
~~~~~~~

Measured by ``.ci/run`` on a clean clone of commit de0319b,
through ``make test`` and ``make coverage``: every case of the list (91 at
the defaults and the small and large sets) and the 19 Verilator testbenches.
``tb_mt_payload_buffer_min`` failed in that run on a check of its own stimulus
(its write row upsets never met the third write slot in Verilator), so its
data was missing and ``make coverage`` stopped. The testbench was then changed
so that those upsets always meet the first three slots (commit 4e7ad93), and
its data from a Verilator coverage run of the changed testbench on the same
RTL was put beside the others and ``make coverage-report`` run again. These
are the figures of that report.

====================================== ============== ============== ============
Runs merged                            Lines          Branches       Cover points
====================================== ============== ============== ============
91 top-level cases and 19 testbenches  410 of 410     342 of 343     100 of 100
                                       (100%)         (99.7%)
====================================== ============== ============== ============

Every file is at 100% of its lines and branches except ``mt_time_base``
(19 of 19 lines, 29 of 30 branches, 96.7%), and every cover point was hit.
``mt_commit_ctrl``, once below the target, is at 11 of 11 lines and 8 of 8
branches. No test was added for coverage in this round.

Three branches are taken out of the figures, each with its reason in the
exclusion file: the stray-address guards of ``mt_ram_1r1w`` (the payload
buffer's rows wrap at the last row) and the bit count guard of
``mt_i2c_target`` (no SCL rise can follow the acknowledge rise before a fall
clears the count). The one branch left is the relock run counter held at its
top value (``mt_time_base`` line 159). It cannot be reached either, because at
the top value the fourth lone strobe at the same phase relocks, which clears
the run before the end of the slot, and a lone strobe at another phase starts
a new run. The exclusion file takes both sides of a ``?:`` together, and the
other side is taken, so the branch stays in the figures as a miss.

The cover properties of the conv and dense checkers joined the report after
that run, and no whole ``make test`` has run since. On the data of the two
engines' own unit testbenches alone (``make cunit-tb_mt_conv_engine
cunit-tb_mt_dense_quant``, then ``verilator_coverage`` and
``dv/coverage/report.py`` on the two files) every one of the 22 was hit:

==================== ============== ==============
Cover property       Conv checker   Dense checker
==================== ============== ==============
``c_low_minus_two``  7,065          3,393
``c_low_minus_one``  7,161          3,465
``c_low_zero``       7,632          3,447
``c_low_plus_one``   7,107          3,429
``c_high_minus_two`` 5,643          3,450
``c_high_minus_one`` 6,822          3,417
``c_high_zero``      7,548          3,429
``c_high_plus_one``  7,104          3,417
``c_high_plus_two``  6,474          3,459
``c_clamp_below``    47             138
``c_clamp_above``    275            90
==================== ============== ==============

The counts are cycles summed over the testbenches' instances (ACC_W 14, 16
and 24), and the clamp counts come from ACC_W 14 and 16 in the conv engine
and from ACC_W 14 in the dense layer.

The top-level build carries the same points. One case at the defaults,
``encoder_b_weight_extremes`` (seed 90), passed in the Verilator coverage
build with the present checkers, and its weights of -8 and +7 hit the low
digits -1 and 0 and the high digits -2 and +2 in both checkers, about 23,000
cycles each, and no clamp. Its data merged with the two testbenches' gives
the same 22 of 22.

After the digit statements moved into the shared macro, the two testbenches
gave the counts of the table above again, point for point, and
``encoder_b_zero_sum`` (seed 83), whose weights are drawn over all 16 codes,
passed in the Verilator coverage build and hit every one of the nine digit
points in each checker (4,011 cycles each in the conv checker, 4,008 in the
dense one) and neither conv clamp point. Merged with the two testbenches'
data, ``dv/coverage/report.py`` found and counted 22 of 22.

Rules and their tests
---------------------

Every number, bound and outcome of the interface specification is checked by
the scoreboard whenever a test drives it, because the model gives every frame
and every read. The table names, for each rule, the tests whose stimulus
reaches it (top-level tests by name, model tests by file in
``dv/model/tests``). Where the specification gives a range or several cases,
the tests reach each end or each case. The I2C target and its register pointer
are left to the I2C tests and are not listed.

=================================== ===============================================================
Rule                                Tests
=================================== ===============================================================
Latency of 64 cycles, one frame per every top-level test (scoreboard, cycle of each frame);
crossing, zero outputs before the   the eleven runs over 20,000 crossings in ``make regress``
first frame (Timing at the ports)
Reset release, reset values,        ``reset_mid_traffic``, ``counters_saturate`` (every counter 0
counters and armed commit cleared,  after a reset, a crossing reset on the first token not counted,
strobe in the first cycle (Reset)   orbit 0); ``test_timebase.py``, ``test_registers.py``
Qualifying offsets and valid words, ``strobe_missing``, ``lock_edges`` (offsets 0, 1 and 31 with one,
offsets 0, 1 and 31                 two and three missing strobes); ``test_aligner.py``
LOCK_N 1 to 7, LOSS_N 2 to 7,       ``lock_edges`` (1 and 2, 7 and 7, a random pair), ``link_loss``,
lock bound, loss (Lock and loss)    ``link_each``; ``test_aligner.py`` (every LOCK_N and offset)
Quiet crossings, header copies,     ``lock_copy``, ``lock_copy_pattern``, ``lock_copy_error``,
the drop beside a second follower   ``lock_copy_early``, ``lock_copy_follower``, the
(Lock and loss)                     ``pattern_live`` cases; ``test_aligner.py``, ``test_pattern.py``
Input link reset                    ``fast_commands``, ``fcmd_invalid``, ``lock_edges``
Delivery, link error flag, disabled ``link_loss``, ``link_each``, ``threshold_link_loss``,
link searched but silent            ``lock_edges`` (a disabled link dies, LINK_LOCKED shows it)
Tag check, TAG_OFFSET 0 to 15,      ``tag_offset``, ``event_counters``, ``tag_wrap`` (TAG_OFFSET 8
mismatch count                      to 15 across the 3563 to 0 wrap, no mismatch counted);
                                    ``test_aligner.py`` (TAG_OFFSET above the crossing number)
Slot phase lock, strobe errors      ``strobe_missing``, ``strobe_off_phase``, ``strobe_doubled``,
(missing, off-phase, doubled)       ``event_counters``, ``threshold_strobes`` (record flags)
A second strobe in the slot of a    ``lock_slot_strobes`` (at power-up, after a reset in mid-run
locking or relocking strobe         and after a late relock)
Relock at phase q, late 1 to 6,     ``relock``, ``relock_each_q`` (every q from 1 to 12, latency
early 7 to 12, flags in flight      checked after each), ``threshold_relock`` (records queued, the
                                    crossing passed over has no record)
Crossing and orbit counters, wrap   ``fast_commands``, ``crossing_reset_off_wrap``, ``tag_wrap``,
modulo 3564 and 256                 ``counters_saturate`` (orbit counter past 255);
                                    ``test_timebase.py``
Fast-command codes, invalid words,  ``fcmd_invalid``, ``fast_commands``, ``counters``,
off-wrap crossing resets            ``counters_saturate``; ``test_fast_commands.py``
Calibration, normalizer,            ``encoder_long``, ``max_code``, ``zero_sum``, ``latent_widths``,
convolution, dense, latent widths   ``params`` (ACC_W 14 and 24); ``test_numbers.py``,
3 to 9 and saturation, energy codes ``test_encoder.py``, encoder_onnx
Topology B: 4-bit weights, clamp    the ``encoder_b`` tests (see "Encoder topology B tests"), with
of the sums at ACC_W, commits       ``encoder_b_clamp`` at ACC_W 14 and 24
between the topologies
Frame fields, placement, idle fill, ``field_edges``, ``bc_n_out_links``, ``commit_live``,
OUT_LINKS 1 to MAX_LINKS            ``check_ranges``; ``test_frame.py``
Frame CRC: message, field bits      the CRC monitor in every top-level test; ``crc_positions``,
taken as 0, placement, training     ``crc_out_links``, ``crc_modes``, ``crc_training``,
frames, the field disabled          ``crc_disabled``, ``crc_commits``, ``crc_long``;
                                    ``test_crc.py``
Training frames, TRAIN_COUNT 0 to   ``out_link_reset`` (0 and 2 to 12, a second output link reset
255, count fixed at the reset       during training), ``train_count_edges`` (255 with a commit of a
                                    new count inside it, then 1); ``test_frame.py``
Best-choice order and ties, BC_N 1  ``best_choice_long`` (equal gains, ``make regress``),
to 16                               ``bc_n_out_links``; ``tb_mt_best_choice``; ``test_selection.py``
Super-trigger-cell groups and       ``stc_long`` (equal gains, ``make regress``), ``max_code_modes``;
positions, ties                     ``tb_mt_best_choice``; ``test_selection.py``
Repeater codes, dead link zero      ``repeater_long``, ``repeater``; ``test_modes.py``
Record format, stream, pointer,     ``threshold_long``, ``threshold_poisson``, ``threshold_full``
cut, BUF_DEPTH 4 to 16              (also at BUF_DEPTH 4 and 16); ``test_buffer.py``
Discards, owed truncation flag,     ``threshold_mode_switch``, ``threshold_shrink_p``,
commits during training, a reset    ``threshold_out_link_reset``, ``threshold_train_commits``,
clears an owed flag                 ``threshold_reset`` (a reset during training with records
                                    queued), ``encoder_b_threshold_switch``; ``test_buffer.py``,
                                    ``test_modes.py``
Record flags of link and strobe     ``threshold_link_loss``, ``threshold_strobes``
errors
Packing table check, every          ``bad_table``, ``repeater``, ``check_ranges`` (every value of
CHECK_STATUS bit                    LATENT_WIDTH, BC_N, OUT_LINKS, LOCK_N, LOSS_N and MODE, the
                                    payload rule of each mode at W = P and W = P + 1, P = 68 in
                                    threshold-sum, also at MAX_LINKS 4), ``encoder_b_refused``,
                                    ``crc_refused`` (bits 2, 3 and 5 by the CRC field),
                                    ``crc_disabled``; ``test_registers.py``, ``test_modes.py``
Register map, read-only and         ``counters``, ``i2c_access``, ``event_counters``; register
unmapped addresses, counter         header check, ``test_defines.py``, ``test_registers.py``
saturation and clear                ``counters_saturate`` (four counters to 255 and cleared)
Commit: targets, check, window,     ``commit_live``, ``cancel``, ``target_3564``,
cancel, second arm, status bits     ``write_in_window``, ``crossing_reset_off_wrap``,
                                    ``commit_targets`` (target rewritten while armed, a rejected
                                    arm over an armed commit, target 0 by a crossing reset),
                                    ``tag_wrap`` (target 3563), ``commit_passed_over`` (a target
                                    that an early relock passes over waits for the counter)
Commits into and out of modes 6     ``auto_commits`` (every other mode both ways, 6 to 7 and back
and 7, AUTO_MAX_CELLS committed     with new weights, records queued where mode 1 is left),
under traffic                       ``auto_limit_commits``, the mode walks and the soak tests
Record upsets of modes 6 and 7      ``auto_upset_disagree``, ``auto_upset_long``, ``auto_upset_map``
(Radiation hardening)               and ``auto_upset_mode_field``
Upset counters                      ``upset_counters``; the upset campaign
Later records intact after an       ``record_length_upset`` (count and map bits of an empty record
upset in the threshold-sum mode     with the buffer nearly full); the upset campaign's unprotected
(Radiation hardening)               sample in ``threshold_long``
=================================== ===============================================================

These rules are still not checked at the ports, or only in part:

* An event in the cycle of a counter clear is lost. The specification fixes
  neither the cycle in which an event is counted nor the cycle of the clear, so
  the model refuses a read that depends on it and no test can place the two
  together.
* Reads see the registers without a held write. A write is held for at most
  one commit window (58 cycles) or a few cycles outside one, while an I2C read
  after a write takes far longer than that at the I2C timing minimum, so the
  case cannot be made at the ports.
* The orbit counter is taken past 255 by a run of crossing resets, not by 256
  orbits of 3,564 crossings (12 million cycles).
