Mountaintop-CONC microarchitecture
==================================

The block is one time-triggered pipeline. The time base starts a token at
phase 0 of every slot and shifts it down a triplicated delay line, one position
per cycle, from position 0 (the strobe cycle) to position L = 64, where the
packer raises m_link_strobe. Every unit acts on the token at fixed positions of
that line. Nothing waits on anything, so one frame per crossing at a fixed
latency follows from the structure.

A unit's result for a crossing is valid from its stated position for 13 cycles,
until the next crossing's result replaces it. Tokens are never closer than 13
cycles (after a relock they are further apart), so a consumer may read a result
in any cycle of that window. Where a result has to wait for a later consumer,
the producing unit re-registers it at token positions 13 apart.

Schedule
--------

==================================== ================== ========= ====================
Step                                 Unit               Positions Result valid from
==================================== ================== ========= ====================
capture of link words and command    aligner, time base 0         1
offset search, lock, cell select     aligner            1 to 3    4 (MT_TP_CELLS)
tag check, link error into the line  time base          4         5
expansion and calibration, 12 issues calib              4 to 18   19 (MT_TP_ENERGY)
module sum, leading one, reciprocal  normalizer         19 to 29
48 fraction multiplies               normalizer         30 to 36  37 (MT_TP_FRAC)
convolution                          conv               37 to 48  49 (MT_TP_ACT)
dense, scale, shift, saturation      dense              49 to 57  58 (MT_TP_LATENT)
raw code delay line                  stc                5 to 57   58
best-choice issue and compare        sorter             19 to 31
rank count into the banks            sorter             21 to 32  33 (MT_TP_BC_SELECT)
rank select, pair hold               sorter             33 to 57  58
2x2 compress, compare and add        stc                30 to 31
2x2 sum code, field hold             stc                44 to 57  58
threshold compare and energy codes   select             19        20
prefix count of unselected cells     select             32, 45    46
slide network                        select             46, 47    48
population count of the map          select             48        49
record body, count and length        select             57        58 (MT_TP_RECORD)
record header                        select             58        59
frame fetch, record n-1 shifted in   buffer             47 to 57  58
map count of record n                buffer             58        59
rows of record n-1 written           buffer             49 to 58
frame share, room, frame outputs     buffer             58, 59    60 (MT_TP_PAYLOAD)
record choice, checks and mask       buffer             59        60
pointers, cut of record n            buffer             60, 61    62
mode payload, flags, sum code        packer             58
buffer fields joined, placement      packer             60 to 62
upset report taken                   packer             60
idle fill or training frame          packer             62        63
frame CRC and output register        packer             63        64 (MT_L)
output self-check, frame events      packer             66, 67    68
==================================== ================== ========= ====================

Configuration groups are copied for use from the positions in the
specification's commit section. The copy for position P is loaded at the end
of the cycle in which the commit token is at position P - 1, from
``tok_commit[P-1]``.

Unit interfaces
---------------

Every unit has ``clk`` and ``rst_n`` (the synchronized, voted reset). Vectors of
repeated items are flat, item i in bits ``W*i+W-1 : W*i``. Each unit with
triplicated state has an ``upset`` output, high in a cycle in which any of its
copies disagree.

Reset synchronizer (mt_reset_sync)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The synchronizer sits in mt_conc and drives ``rst_n`` of every unit. It has
three chains of two flops, each cleared asynchronously by the pin's rst_n and
loading 1 once it is released. ``rst_n_sync`` is the 2-of-3 vote of the second
flops, so the core leaves reset on the second edge that samples the pin high.

Each chain also carries two settle flops, cleared with it. Every first settle
flop loads the vote of the chains, and every second one loads the first
settle flop of its own chain. The vote of the three second settle flops
(``settled``) goes high two cycles after ``rst_n_sync``:

================================= ===== ==========================================
Register                          Count Content
================================= ===== ==========================================
``chain_{a,b,c}_meta_reg``        3     first flop of a chain, samples the release
``chain_{a,b,c}_sync_reg``        3     second flop of a chain, voted into
                                        ``rst_n_sync``
``settle_{a,b,c}_first_reg``      3     vote of the chains, one cycle later
``settle_{a,b,c}_second_reg``     3     first settle flop of the same chain,
                                        voted into ``settled``
================================= ===== ==========================================

The ``mismatch`` output is the chains' disagreement while ``settled`` is
high, ORed with any disagreement among the first or the second settle flops.
We need the mask because the pin can rise inside the sampling spread of the
three chains. Two of them then release on edge k and the third on edge k + 1,
and their one-cycle disagreement is not an upset. Without the mask it would
be counted in UPSET_CONTROL_COUNT and set bit 1 of the first frame's report.
The first settle flops load the vote rather than their own chain, so a late
chain leaves the three settle chains in step and raises nothing.

For example, with the pin rising between edges 0 and 1 and chain c sampling it
one edge late (cycle n starts at edge n):

===== ========== ========== ============== ============== =========== ========
Cycle Meta a b c Sync a b c ``rst_n_sync`` First settle   ``settled`` mismatch
===== ========== ========== ============== ============== =========== ========
1     1 1 0      0 0 0      0              0 0 0          0           0
2     1 1 1      1 1 0      1              0 0 0          0           0
3     1 1 1      1 1 1      1              1 1 1          0           0
4     1 1 1      1 1 1      1              1 1 1          1           0
===== ========== ========== ============== ============== =========== ========

Cycle 2 is the first cycle after reset, and the chain compare is masked in
cycles 2 and 3 (MT_RESET_SETTLE = 2). A single flip of any flop never changes
``rst_n_sync`` or ``settled``, because both are votes. After the window, a
flip held in cycle t shows as follows:

============================= ==================== =====================================
Flop flipped                  ``mismatch`` high in Why
============================= ==================== =====================================
``chain_x_meta_reg``          t + 1                reaches the compared flop an edge later
``chain_x_sync_reg``          t
``settle_x_first_reg``        t and t + 1          passed on to the second settle flop
``settle_x_second_reg``       t
============================= ==================== =====================================

A chain flop whose flip would show in the window raises nothing. The settle
flops are never masked, so a flip of one is reported in the window too. Note that a first settle flop's flip gives two
mismatch cycles and is counted twice in UPSET_CONTROL_COUNT, which counts
cycles. While the pin is low every flop is held clear, so a flip there does
not last and ``mismatch`` stays low.

The vote feeding the first settle stage is one majority gate between flops,
and ``mismatch`` is a few gates after flops on its way to the upset registers
of mt_cfg_rad, so neither path is close to the clock.

Time base (mt_time_base)
~~~~~~~~~~~~~~~~~~~~~~~~

======================= === ======== ===========================================
Port                    Dir Width    Use
======================= === ======== ===========================================
s_link_strobe           in  1        crossing strobe
s_fast_cmd              in  8        fast-command word
cfg_tag_offset          in  4        tag group
link_deliver            in  12       from the aligner, valid from position 4
link_tag                in  36       from the aligner, valid from position 4
link_error              in  12       from the aligner, valid from position 4
commit_fire             in  1        from the radiation unit, in cycle 0
tok_valid               out L+1      token at position p; bit 0 is phase 0
                                     of a locked slot
tok_commit              out L+1      commit token at position p
tok_crossing_reset      out 1        cycle 0 of a token whose command is a
                                     crossing reset (combinational)
cnum_next               out 12       number the next token takes without a
                                     crossing reset, stable from phase 1
align_restart           out 1        token at position 2 carries an input
                                     link reset
pack_strobe_err         out 1        line bits seen at position 58
pack_link_err           out 1
pack_train              out 1        token at 58 carries an output link reset
crossing_number         out 12       valid from position 58
phase                   out 4        slot phase (free-running while unlocked)
phase_locked            out 1
orbit_count             out 8
ev_strobe_err           out 1        one-cycle pulse per strobe error
ev_fcmd_invalid         out 1        one-cycle pulse per invalid word
ev_off_wrap             out 1        one-cycle pulse per off-wrap reset
ev_tag_mismatch         out 1        one-cycle pulse per mismatching crossing
upset                   out 1
======================= === ======== ===========================================

Link aligner (mt_link_aligner)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

======================= === ======== ===========================================
Port                    Dir Width    Use
======================= === ======== ===========================================
s_link_data             in  384      link words
s_link_strobe           in  1        words are taken when tok_valid[0] and this
tok_valid               in  L+1
align_restart           in  1
cfg_link_enable         in  12       align group
cfg_lock_n              in  3
cfg_loss_n              in  3
cell_code               out 336      cell i at 7i, valid from position 4
link_deliver            out 12       valid from position 4
link_error              out 12       enabled and not delivering
link_tag                out 36       tag at the lock offset
link_locked             out 12       live lock flags
cfg_pattern_source      in  12       pattern group, selects the capture per link
cfg_pattern_slip        in  5        pattern group, for the delivery rule
gen_word                in  384      generated words for this cycle's capture
gen_fail_high           in  12       captured bits 31:k come from a flagged word
gen_fail_low            in  12       captured bits k-1:0 come from a flagged word
gen_parity_fail         in  12       for the snapshot
gen_predict_fail        in  12       for the snapshot
pattern_restart_link    in  12       restart these links at this lock decision
captured_word           out 384      words as captured, held for the slot
captured_valid          out 1        captured with a strobe
captured_parity_fail    out 12       held with the captured words
captured_predict_fail   out 12       held with the captured words
upset                   out 1
======================= === ======== ===========================================

A link that selects the generator captures gen_word in place of its
deserializer word, and keeps the generator's failure bits of this capture and
the previous one next to the words. With lock offset o and slip k, the aligned
word of crossing n takes bits of the high part of c(n) always, of the low part
of c(n) when o < k, of the low part of c(n - 1) when o > 0 and k > 0, and of
the high part of c(n - 1) when o > k. If any of those parts is flagged, the
link does not deliver, and the error flag follows from the usual rule. The
failure bits are zero for deserializer words and for words captured without a
strobe, so a link on the deserializer behaves exactly as before.
pattern_restart_link is ORed into the link's restart input, which the lock
decision at position 2 reads like align_restart. It also goes to the link on
its own, and there it clears the valid bits of prev and prev2 at the lock
decision and keeps that crossing from being counted.

The run counters step at every lock decision, locked or not. An offset's run
goes up by one, saturating at 7, when its qualify bit is set on a counted
crossing, and goes to 0 otherwise. Only a dropped lock overrides the step, and
it clears all 32.

The compare tree finds the leader. It has 31 nodes over the 32 updated runs.
Each node keeps the longer run of its two inputs with its offset and is marked
tied when the two runs are equal or the input it keeps is tied, so the root
names a single offset only when that offset's run is longer than every other.
Beside it, a pair tree of 31 nodes tells whether two offsets have runs of 2 or
more. A leaf is set when its offset qualifies with a nonzero old run, which
needs no compare. Each node passes on the OR of its inputs and reports a pair
when both inputs are set or either input already reports one. A crossing is
quiet when the compare root is not tied and the pair root reports no pair. For
example, a header at run 5 beside a copy at run 2 leaves the root untied, but
the pair tree reports the copy and the crossing is not quiet.

The quiet count is a 2-bit triplicated register, and beside it a 1-bit
triplicated register (quiet_first) records whether the leader of the last
quiet crossing had a run of 1. The count must grow only while one offset leads
every quiet crossing, and we tell that from the root's run instead of keeping
the leader's offset. On a quiet crossing no other offset has a run of 2 or
more, so on the next crossing the same leader, if it qualifies again, has a
run of at least 2 and leads, while any other leader has a run of 2 at most. A
root run of 3 or more is therefore the same leader, a run of 1 is a new one,
and a run of 2 is the same leader only when quiet_first is set. For example,
a header at run 5 leads a quiet crossing and then fails, and a copy that
qualified once on that crossing leads the next with a run of 2. quiet_first
is clear, so the count restarts at 1 instead of going on to the third quiet
crossing.

A quiet crossing of a searching link with the same leader adds one to the
count, up to 3, a quiet crossing with a new leader writes 1, and every other
decision writes 0 to the count and to quiet_first, among them the lock itself
and every decision while locked. A restart (input link reset or new stream)
zeroes the old count before the step, as it does the runs. The link locks to
the root's offset on a quiet crossing with the same leader when the count was
already 2 and the root's run has reached LOCK_N. The link_lock proof checks
the run test against a model that keeps the leader's offset.

While the link is locked, every offset that qualifies with an old run of 6 or
7 sets a follower bit. A one-hot decode of the lock offset masks the lock
offset's own bit, and any bit left drops the lock. This drop and the one at
LOSS_N failures clear the loss count and the runs in the same decision.

Both trees are five levels deep, 3-bit compares and muxes in one and AND-OR
gates in the other. They lie between the qualify register and the copies of
the lock flag, the lock offset, the quiet count and quiet_first. The run
counters take nothing from them, so their own path is the 3-bit increment and
the drop mux.

Pattern generator (mt_pattern_gen)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The generator keeps two staged entries. A holds the entry of the crossing
being captured and B the entry of the next crossing. At each capture A takes
B, and the slot that follows reads the entry two crossings ahead into B. The
generated word of link j is cut from the two at the slip in the cycle before
the capture, so the aligner's capture mux is its only logic in the capture
path.

======================= === ======== ===========================================
Port                    Dir Width    Use
======================= === ======== ===========================================
tok_valid               in  L+1
cnum_next               in  12       this token's number at position 0
tok_crossing_reset      in  1        with tok_valid[0]: this token is number 0
s_link_strobe           in  1        the count needs a strobed capture
cfg_pattern_source      in  12       pattern group
cfg_pattern_length      in  3
cfg_pattern_slip        in  5
cfg_pattern_header      in  1
cfg_pattern_tag_offset  in  4        the pattern group's own TAG_OFFSET
pattern_copy            in  1        pulse in cycle 1 of the target token
pattern_restart         in  12       valid with pattern_copy
pattern_win_read        in  1        read the row of pattern_win_addr now
pattern_win_write       in  1        start the read-modify-write now
pattern_win_addr        in  10       {entry, word, byte}
pattern_win_wdata       in  8
pattern_win_rdata       out 8        from the cycle after the read, held
gen_error_event         out 1        position 4 of a counted token
pattern_upset           out 1        voted state mismatch
gen_word                out 384      valid at the capture (position 0)
gen_fail_high           out 12       valid at the capture
gen_fail_low            out 12       valid at the capture
gen_parity_fail         out 12       valid at the capture
gen_predict_fail        out 12       valid at the capture
pattern_restart_link    out 12       position 2 of the token after the copy
======================= === ======== ===========================================

Every slot of a token m runs the same steps while the generator owns the
memory:

======== ======================================================================
Position Step
======== ======================================================================
0        capture: A takes B, the token's number is registered
1        (m + 2) mod 3564 and (m + 1) mod 3564, one compare and one add each
2        entry, header tag and ownership taken with the settings after a copy;
         B's staged-for numbers and valid bit are loaded
3        read the parity row 8e + 6
4 to 9   read data rows 8e to 8e + 5
5 to 10  each data row arrives: parity checked, header replaced, two words
         written into B
12       generated words cut from A and B at the slip
======== ======================================================================

The header tag is ((n - TAG_OFFSET) mod 3564) mod 8, taken the same way as
the time base does it. The parity is checked on the word as read, before the
header is replaced. A slot that does not own the memory reads nothing and
clears B, so its entry never holds an undefined word and is flagged as staged
for a wrong number.

The prediction check sits at the capture. A is on time when its staged-for
number equals the token's number, and B when the number of the crossing before
its own does. B keeps that second number, so the check is two 12-bit compares
against cnum_next and two against zero, selected by tok_crossing_reset. An
entry read while the generator did not own the memory carries a cleared valid
bit and is never on time. A flagged word is a parity failure or a late entry.
gen_fail_high takes A's flags, and gen_fail_low takes B's flags when the slip
is not zero. A capture with a strobe that has either flag on a link that
selects the generator raises gen_error_event at position 4.

A window byte write uses the port in the four cycles from the cycle a in which
it is applied:

===== ============================================================
Cycle Port
===== ============================================================
a     read the data row
a + 1 read the parity row, merge the byte into the data row
a + 2 write the data row, compute the word's new parity
a + 3 write the parity row with the word's bit replaced
===== ============================================================

A window read uses the port in its own cycle, and the byte is taken straight
from the RAM output in the next cycle and held in a register from then on.
The configuration unit refuses every window access while the generator owns
the memory, and the writes are applied only at slot phases 3 to 9 outside a
commit window. A read-modify-write therefore never overlaps a slot's reads,
and the port needs no arbiter beyond a fixed priority (read-modify-write,
window read, slot read). The bound checker asserts both.

A copy that changes a link's source, or its slip while it selects the
generator, stores pattern_restart in a voted mask. The mask waits for the next
capture (T + 1) and is driven on pattern_restart_link at that token's position
2, where the lock decision reads it, as the input link reset does for every
link.

The voted state is everything kept from one crossing to the next: the
staged-for numbers of A and B, the number before B's, both valid bits, the
restart mask and its two sequencing bits. Their mismatches form
pattern_upset. The staged words, the parity failure bits and the
window's registers are not voted, and the staged words are not reset.

One-port RAM (mt_ram_1rw)
~~~~~~~~~~~~~~~~~~~~~~~~~

mt_ram_1rw has one port (s_en, s_we, s_addr, s_wr_data) and m_rd_data one
cycle after a read. The output holds in every cycle that does not read,
including writes. Reset and out-of-range rules are those of mt_ram_1r1w. With
MT_RAM_MACRO defined and more than 4,096 bits, mt_ram_1rw_macro puts the array
on fakeram7_128x64. The Liberty of that macro defines rd_out only after a read,
so the wrapper selects the macro output for one cycle after each read and
holds it in a side register otherwise. The testbench model of the macro
returns X after a write or an idle cycle, so a reliance on those cases fails
tb_mt_ram_1rw.

Unpacker and calibration (mt_unpack_calib)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

======================= === ======== ===========================================
Port                    Dir Width    Use
======================= === ======== ===========================================
tok_valid               in  L+1
cell_code               in  336      valid from position 4
cfg_gain                in  528      calib group, gain i at 11i
energy                  out 912      cell i at 19i, valid from position 19
sum_save                out 25       module sum in carry-save form, valid from
sum_carry               out 25       position 19: S = sum_save + sum_carry
======================= === ======== ===========================================

Normalizer (mt_normalizer)
~~~~~~~~~~~~~~~~~~~~~~~~~~

======================= === ======== ===========================================
Port                    Dir Width    Use
======================= === ======== ===========================================
tok_valid               in  L+1
energy                  in  912      valid from position 19
sum_save, sum_carry     in  25 each  valid from position 19
fraction                out 384      cell i at 8i, valid from position 37
module_sum              out 25       valid from position 58
zero_sum                out 1        valid from position 58
======================= === ======== ===========================================

Convolution engine (mt_conv_engine)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The engine has four carry-save trees (``mt_digit_sum``), one per output
position, and runs eight passes over them, one per cycle. Pass p selects its
digits at position 37 + p and goes through five stages: select, sum, add,
shift and round. Its four results leave the round stage at position 41 + p.
Passes 0 to 6 wait in slot registers, and the activation register takes the
slots and the last pass together at position 48, so all activations are valid
from position 49 in both topologies.

A tree never sees a padding term, so the trees of outputs (0,0), (0,1), (1,0)
and (1,1) have 12, 18, 18 and 27 terms. A term is an 8-bit fraction times a
digit from -2 to +2, coded as negate, two and one (``MT_DIGIT_*``). The
digits of every weight come from ``mt_booth_recode``, for both readings of
the weight bits, and the select stage picks those of the pass in turn.

Passes
^^^^^^

In topology A each pass is a whole filter, and each ternary weight is a digit
of -1, 0 or +1. In topology B a 4-bit weight is split into radix-4 Booth
digits, w = 4 d1 + d0, and each filter takes two passes:

======= ======================== =============================================
Pass    Topology A               Topology B
======= ======================== =============================================
2f      filter 2f                filter f, high digits d1 (-2 to +2)
2f + 1  filter 2f + 1            filter f, low digits d0, plus 4 times the
                                 sum of pass 2f
======= ======================== =============================================

B thus has 4 filters times 2 digits, the same 216 terms per output position
as A's 8 filters of 27. The low digit reads bits 1 and 0 with a zero below
them, so it is never +2. For example, -8 (1000) gives d1 = -2 and d0 = 0, and
+7 (0111) gives d1 = +2 and d0 = -1. The shift of pass p is CONV_SHIFT[p] in A
and CONV_SHIFT[p / 2] in B, selected at position 39 + p.

Combining the digit sums
^^^^^^^^^^^^^^^^^^^^^^^^

The x4 of the high digit is applied after the tree, so every term of both
passes is at most 510 in magnitude. The add stage of a high pass resolves its
sum S1 and keeps it in ``high_sum_reg`` for one cycle. The add stage of the
following low pass reduces its own save and carry rows and 4 S1 to two rows
with one row of full adders, and resolves them with the same carry-propagate
add, which gives S = 4 S1 + S0. ``high_sum_reg`` is loaded only in the add
stage of a high pass of B and is zero in every other cycle, so A and the high
passes add zero.

We combine in the add stage rather than after the tree because the sum stage
is the longest path of the unit. The add stage has one full-adder row and a
17-bit add, still shorter than the sum stage. Only the low 15 bits of S1 are
kept, because 4 S1 is taken modulo 2^17.

Widths and clamp
^^^^^^^^^^^^^^^^

The trees and the add are 17 bits wide (``MT_CONV_TREE_W``) at every ACC_W.
The largest sum of B is 27 x 255 x 8 = 55,080 in magnitude, so 17 signed bits
hold every sum exactly, and bits lost modulo 2^17 on the way do not matter.

The specification clamps the sum to the signed ACC_W range before ReLU. A sum
below the range gives activation 0 with or without the clamp, so the engine
takes ReLU from bit 16 of the exact sum and only limits a positive sum to
2^(ACC_W-1) - 1, which is needed below ACC_W 17. A sum can therefore never
wrap. For example, a filter of all -8 on 27 fractions of 255 sums to -55,080,
which a 16-bit sum would wrap to +10,456. The engine sees bit 16 set and gives
0. A filter of all +7 on the same fractions sums to 48,195, which is limited
to 32,767 at ACC_W 16, so a shift of 8 gives 128 rather than 188.

The shift stage doubles the positive sum and shifts it right by sh, which
leaves the half bit at bit 0 and the kept bits above it, and any bit above
those saturates. The round stage adds the half bit.

Output and topology changes
^^^^^^^^^^^^^^^^^^^^^^^^^^^

In A the activation register takes the round stage and slots 6 to 0. In B the
low passes hold the finished filters: filter f waits in slot 2f + 1 and
filter 3 is in the round stage at position 48. They become activations 0 to
15, and activations 16 to 31 are loaded as zeros, which the dense engine
relies on.

Every stage reads ``cfg_conv_topology`` directly. A commit changes it at
position 37 of its target crossing, and the crossing before loaded its
activations at its own position 48, at least two cycles earlier, so all passes
of a crossing see one topology. The zeros are loaded with the activations
rather than masked at the output, because the crossing before is still valid
at the outputs (up to its position 61) when the new topology arrives. The
checker asserts that the bit is steady over positions 38 to 48.

======================= === ======== ===========================================
Port                    Dir Width    Use
======================= === ======== ===========================================
tok_valid               in  L+1
fraction                in  384      valid from position 37
cfg_conv_weight         in  432      conv group, weight w at 2w in A and at
                                     4w in B
cfg_conv_shift          in  32       filter f at 4f
cfg_conv_topology       in  1        conv group, 1 in topology B (MODE 5)
activation              out 256      activation a at 8a, valid from position
                                     49; 16 to 31 are zero in B
======================= === ======== ===========================================

======================= ============== ========================================
Register                Width          Content
======================= ============== ========================================
digit_reg               81             digits of the pass, weight k of the
                                       filter at 3k
sum_save_reg            4 x 17         save row of each output position
sum_carry_reg           4 x 17         carry row of each output position
high_sum_reg            4 x 15         S1 of a high pass of B, otherwise zero
positive_reg            4 x (ACC_W-1)  sum after ReLU and the upper limit
shift_reg               4              shift of the pass in the shift stage
kept_reg                4 x 9          kept bits and the half bit
over_reg                4              saturation
slot_reg                7 x 32         results of passes 0 to 6
activation_reg          256            output, reset to zero
======================= ============== ========================================

Parameter ACC_W sets the signed width of the sums.

Dense and quantizer (mt_dense_quant)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Four lanes compute the 16 latents in four batches, latents 4b to 4b + 3 in
batch b. In both topologies a latent is the sum of 32 digit terms, each an
unsigned term value times a digit from -2 to +2, so one carry-save tree per lane
(``mt_digit_sum``) serves both. cfg_dense_topology is high for topology B.

=========== =================================== =======================================
Terms       Topology A                          Topology B
=========== =================================== =======================================
0 to 15     act[t] x ternary digit of D[j][t]   act[t] x low digit of D[j][t]
16 to 31    act[t] x ternary digit of D[j][t]   4 act[t-16] x high digit of D[j][t-16]
=========== =================================== =======================================

A ternary weight is already a digit of -1, 0 or +1. A 4-bit weight of B is
split by ``mt_booth_recode`` into radix-4 Booth digits, D = 4 d1 + d0, where
d1 comes from bits 3 to 1 and d0 from bits 1 and 0 with a zero below them. So
d0 runs from -2 to +1 only, while d1 takes all five values. For example, -8
gives d1 = -2 and d0 = 0, and +7 gives d1 = +2 and d0 = -1. The factor of four
of the high digit goes into the term value, which is therefore 10 bits wide.

A batch of B reads the same 256 bits of the dense group as a batch of A,
because 16 nibbles take as many bits as 32 ternary pairs. The digits and the
term values are registered at the end of the select cycle, so the sum stage
starts from registers and holds only the digit select and the tree. Both
registers load every cycle, which is safe because the activations and the
dense group hold still over the whole window. The configuration changes the
topology only at position 49 of a commit's target token, so all four batches
of a crossing see the same one.

====== ============= ============================================================
Stage  Batch b at    Work
====== ============= ============================================================
select 49 + b        weights of the batch recoded to digits, term values
sum    50 + b        32 terms per lane into a carry-save pair, 16 bits
add    51 + b        carry-propagate add, clamp, ReLU
scale  52 + b        product with DENSE_SCALE
shift  53 + b        shift by DENSE_SHIFT, keeping the half bit
round  54 + b        round half up, saturate to 2^LW - 1, batches 0 to 2 wait in
                     slot registers
load   57            batch 3 and the slots into the output register
====== ============= ============================================================

The tree is MT_DENSE_TREE_W = 16 bits wide and exact modulo 2^16. A sum is at
most 8,160 in magnitude in A and 32,640 in B, both within the signed 16-bit
range, so the result is the exact sum at every ACC_W. The add stage then clamps to the signed ACC_W range. We build only the
upper side, which turns a sum of 2^(ACC_W-1) or more into 2^(ACC_W-1) - 1. The
lower side is left out because ReLU takes every negative sum to zero, clamped
or not. At ACC_W 16 and above the clamp cannot act, so the positive value is
min(ACC_W, 16) - 1 bits wide and the scale product four bits wider. For
example, at ACC_W 14 sixteen activations of 255 on weights of +7 give 28,560,
which the add stage turns into 8,191.

======================= === ======== ===========================================
Port                    Dir Width    Use
======================= === ======== ===========================================
tok_valid               in  L+1
activation              in  256      valid from position 49, only 0 to 15 used
                                     in B
cfg_dense_topology      in  1        dense group, high for topology B (MODE 5)
cfg_dense_weight        in  1024     dense group, weight w at 2w in A and at 4w
                                     in B
cfg_dense_scale         in  64       latent j at 4j
cfg_dense_shift         in  64       latent j at 4j
cfg_latent_width        in  4        dense copy of LATENT_WIDTH
latent                  out 144      latent j at 9j, zero above LW, valid from
                                     position 58
======================= === ======== ===========================================

Parameter ACC_W sets the signed range of the clamp.

Best-choice sorter (mt_best_choice)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The sorter gives every cell a rank, the number of cells that beat it. A cell
beats another when its energy is higher, or equal and its address lower. This
is a strict order, so the 48 ranks are a permutation of 0 to 47, and the cell
of rank r is picked with a one-hot match instead of a search.

Four cells are issued per cycle, cells 4k to 4k + 3 at position 19 + k. One
position later each is compared with all 48 energies. We fold the tie-break
into the compare by appending one bit: cell j beats issued cell i when
{E_j, j < i} > {E_i, 0}, a single 20-bit compare that never lets a cell beat
itself. Whether j < i depends on the group in flight, so that bit comes from
the token line. At position 21 + k a carry-save tree and one 6-bit add count
the 48 wins into a rank, and the rank and the 7-bit energy code of each cell
are written into slot k of the rank and code banks. The banks are complete at
position 33 (MT_TP_BC_SELECT), where each rank below 16 matches its cell and
takes its address and code. The pairs are re-registered at 44 and 57, so they
are valid from position 58 (MT_TP_SEL_PAYLOAD) for the slot, like the latents.

The longest stage is the compare, a 12-to-1 issue mux feeding 192 compares of
20 bits in the cycle before. The count stage has nine full-adder levels and a
6-bit add.

Note that the next token writes slot 0 at its own position 21, which is 34 of
this token at the earliest. The select must therefore stay at position 33 or
34.

The sorter always sends 16 pairs. The packer keeps the first N with its own
copy of BC_N and zeroes the rest, so the sorter does not read the select
group's copy.

For example, with 1000 at cells 5 and 9, 999 at cell 40 and zero elsewhere,
cells 5, 9 and 40 take ranks 0, 1 and 2. The 45 zero cells take ranks 3 to 47
in address order, so pair 3 is cell 0 and pair 15 is cell 14.

======================= === ======== ===========================================
Port                    Dir Width    Use
======================= === ======== ===========================================
tok_valid               in  L+1
energy                  in  912      valid from position 19
bc_payload              out 208      pair r at 13r, address in the low 6 bits
                                     then the 7-bit code, rank order, valid
                                     from position 58
======================= === ======== ===========================================

Super-trigger-cell and repeater (mt_stc_repeater)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Group k covers plane k / 4, rows 2 ((k mod 4) / 2) and the next, columns
2 (k mod 2) and the next. Group 5, for example, holds cells 18, 19, 22 and 23,
and its member p = 2 dr + dc is the cell at row offset dr and column offset dc.

A group sum reaches 21 bits, too wide for two chained adds in a cycle. At
position 30 each group is compressed to carry-save form by two full-adder
levels, and its members are compared pairwise in six 19-bit compares. At 31
the sum is resolved by one 21-bit add and the position of the largest member
is encoded. A member wins when it is above every member at a lower position
and at least every member at a higher one, so ties go to the lower position.
The sum waits in its register until position 44, where it becomes its 8-bit
code, and the field is re-registered at 57. We start at position 30 instead of
19 so that the 21-bit sums, not the 120-bit fields, carry the crossing across
the extra slot.

The repeater path holds the aligner's 48 codes in five registers loaded at
positions 5, 18, 31, 44 and 57. Each is loaded inside the window of the one
before, and five is the least that spans positions 4 to 58.

======================= === ======== ===========================================
Port                    Dir Width    Use
======================= === ======== ===========================================
tok_valid               in  L+1
cell_code               in  336      valid from position 4
energy                  in  912      valid from position 19
stc_payload             out 120      field k at 10k, 8-bit code of the sum then
                                     the 2-bit position, valid from position 58
raw_payload             out 336      code of cell i at 7i, valid from position
                                     58
======================= === ======== ===========================================

Packer and framer (mt_packer)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

======================= === ============ =======================================
Port                    Dir Width        Use
======================= === ============ =======================================
tok_valid               in  L+1
pack_strobe_err         in  1            seen with tok_valid[58]
pack_link_err           in  1
pack_train              in  1
crossing_number         in  12           valid from position 58
module_sum              in  25           valid from position 58
zero_sum                in  1            valid from position 58
latent                  in  144          valid from position 58
bc_payload              in  208          valid from position 58
stc_payload             in  120          valid from position 58
raw_payload             in  336          valid from position 58
buf_payload             in  PAYLOAD_W    from the buffer, valid from position
                                         60
buf_pointer             in  9            valid from position 60
buf_trunc               in  1            valid from position 60
buf_record              in  1            valid from position 60, the record
                                         was chosen (modes 6 and 7)
buf_record_cut          in  1            valid from position 60, the record
                                         left as its header alone
upset_report            in  4            regions with a mismatch, from the
                                         radiation unit, every cycle
cfg_mode                in  3            pack group
cfg_latent_width        in  4
cfg_bc_n                in  5
cfg_out_links           in  4
cfg_train_count         in  8
cfg_header              in  8
cfg_idle_word           in  32
cfg_train_word          in  32
cfg_field_start         in  81           field kind k at 9k
cfg_field_enable        in  9
cfg_payload_cap         in  9
m_link_data             out MAX_LINKS*32 frame, valid from position 64
m_link_strobe           out 1            high at position 64
frame_training          out 1            high at position 58 when the frame is
                                         a training frame
frame_event             out 5            one-cycle pulses at position 68, see
                                         Frame events
frame_crossing          out 12           crossing number of the frame, valid
                                         from position 64 to 76
upset                   out 1
======================= === ============ =======================================

At position 58 the packer takes the payload of its own MODE copy and zeroes
it above the mode's width W, turns the module sum into its code and steps the
training count. Encoder B (mode 5) places the latents as mode 0 does, LW bits
each from payload bit 0, and the mode field carries 5. Best-choice pairs from N up are masked with the pack group's
BC_N. The payload buffer answers only at position 60, so the seven field values
are completed there, together with the upset report. In threshold-sum mode the payload field takes the
buffer's bits and the record pointer field takes its pointer. In every other
mode the pointer field is 0x1FF and the buffer's bits are ignored. The
truncation flag comes from the buffer in every mode, because the first data
frame after a discard is flagged even when it is no longer in threshold-sum.

In modes 6 and 7 the packer takes the latents at 58 as in modes 0 and 5, and
the buffer's registered choice decides at 60 what the frame carries. We call
a frame with buf_record high in one of these modes a record frame. It takes
the buffer's bits as its payload, 6 in the mode field and 0 in the record
pointer field, and ORs buf_record_cut into the truncation flag. A latents frame
keeps the latents, carries 0x1FF as its pointer and names its topology in the
mode field, 0 in mode 6 and 5 in mode 7. The payload, the mode field and the
pointer all follow the one flop, so a flip of buf_record swaps the whole frame
between its two forms and never gives a record with a latents code. The
selects sit in front of the log shifters at 60, beside the choice between the
threshold-sum and the placed payload that was already there.

Each field then has its own log shifter to its start bit, three shift bits a
cycle at positions 60, 61 and 62. The upset report (kind 8) has one as well.
The CRC field (kind 7) has no shifter, because it has no value before 63. At 62 the placed fields are ORed with the
idle fill into the frame register. The coverage of the enabled fields, the
CRC's half word among them, and IDLE_WORD all belong to the pack group, so the
fill is a static vector and the stage costs one OR more than the placement
alone. A training frame (TRAIN_WORD below OUT_LINKS, IDLE_WORD above) is
picked at 62 as well, which leaves position 63 to the CRC. Nothing happens at
position 59.

For example, with the reset table, the record pointer enabled at bit 35, the
payload moved to bit 44 and P = 80, a buffer pointer of 3 appears as the value 3
in bits 3 to 11 of link 1, and payload bit 0 lands in bit 12 of link 1.

The payload field is max(336, PAYLOAD_W) bits wide, cut to the frame, where
PAYLOAD_W is the buffer's width below.

Frame CRC
^^^^^^^^^

At 63 the frame register is ANDed with a static mask that keeps links 0 to
OUT_LINKS - 1 and clears the CRC's own 16 bits, and sixteen XOR trees
(``mt_crc_tree``) give the remainder. Frame bit b has the weight
x^(b+16) mod G whatever OUT_LINKS is, so the taps of every tree are fixed, and
a constant function works them out at elaboration. The initial value adds
0xFFFF x^(32 OUT_LINKS) mod G, one of MAX_LINKS constants picked by OUT_LINKS,
as one more leaf of each tree.

The remainder is copied to every half word, ANDed with a static half-word
enable and ORed into the output register, so remainder bit j lands on frame
bit start + j. The enable is set for the half word at start / 16 in data
frames with the field enabled, and nowhere in training frames. A data frame
has zeros in the CRC bits of the frame register, because no field is placed
there and the fill leaves them out. The table check keeps the start a
multiple of 16, so we decode only start bits 8 to 4.

At MAX_LINKS 13 a tree has 189 to 222 taps, which is eight levels of
two-input XOR. With the mask, the constant leaf, the enable and the OR the stage is
about eleven levels deep. Its slack is under Timing below.

Output self-check
^^^^^^^^^^^^^^^^^

A second ``mt_crc_tree`` reads the output register (``link_data_reg``)
through the same static mask and recomputes the remainder of the frame held
there. We compare it with the half word that the CRC start selects, read from
the output register as well. Let S be the cycle in which m_link_strobe is
high. The check reads the register in S + 2 and registers the 16-bit
difference. In S + 3 the OR of the difference goes to the event register,
qualified by a checked flag that is loaded with the output register and set
for data frames with the field enabled. The mismatch pulse therefore leaves
in S + 4 together with the frame's flags.

A flip of an output register bit in the enabled links is counted when it
takes effect before the rising edge that ends S + 2. A later flip, while the
frame is still held until S + 12, is not counted, and neither is a flip in a
link from OUT_LINKS up, which the CRC does not cover. The check reads the pack
group until S + 2 (position 66), and the next token copies a new group at its
own position 58, at S + 7 at the earliest, so the check keeps no copy of the
table.

Frame events
^^^^^^^^^^^^

frame_event feeds the frame counters of the configuration unit. Every bit is
a one-cycle pulse in cycle S + 4 (``MT_FRAME_EVENT_DELAY``), in the bit order
of FRAME_COUNTER_CLEAR:

=== =========================================================================
Bit Pulse in S + 4
=== =========================================================================
0   link error flag of the frame
1   zero-sum flag of the frame
2   truncation flag of the frame
3   strobe error flag of the frame
4   self-check mismatch, in a data frame with the CRC field enabled
=== =========================================================================

The flags are those the packer computes for every data frame, whether or not
the error flags field is enabled, and all five bits are 0 for a training
frame. The flags and the checked flag are loaded with the output register. A
chain of three flops carries the strobe to S + 3, and every pulse is ANDed
with it, so no pulse occurs without a frame. The chain and the event register
are datapath, but they have a synchronous reset so that no pulse comes out of
a random start. An upset in them can miscount one frame.

Upset report
^^^^^^^^^^^^

The configuration unit gathers the mismatches of the four regions and hands
them to us on ``upset_report``: bit r is high in cycle t + 2 for a mismatch
of region r in cycle t. We OR them into ``report_acc_reg``, a 4-bit register
with a synchronous reset. In the cycle in which a data frame's token is at
position 60 the frame takes the register with its other field values, and
the register starts again from that cycle's ``upset_report`` rather than from
zero, so no pulse falls between two windows. A training frame takes nothing
and leaves the register alone, so its window goes to the next data frame. A
data frame takes and restarts the register whether its report field is
enabled or not.

A pulse on ``upset_report`` in cycle u therefore goes out in the first data
frame whose position 60 comes in cycle u + 1 or later. For example, with data
frames at strobe cycles 1000 and 1013, their positions 60 are cycles 996 and
1009. Pulses in cycles 996 to 1008, which are mismatches of cycles 994 to
1006, go out in the frame at 1013.

The value goes through its own ``mt_field_place`` and ``mt_field_cover`` like
the other placed fields and is ANDed only with the field's enable. The fill at
62 gets one more field in its OR. The CRC at 63 covers the report like any
other bit of the frame, so neither the CRC trees nor the self-check change.

The register is not triplicated. It is reset and only ORed into, so a flip
there can add or drop a bit in the one data frame that takes it. The
packer's ``upset`` output still comes from the training counter alone.

Timing
^^^^^^

We synthesize the packer alone at 85% of the period (1635 ps) at the slow
corner with the default parameters, to see the room left in each stage. For
version 1.4 the worst slack by the register that a path ends in was:

========== ============================================= ===========
Loaded at  Paths ending in                               Worst slack
========== ============================================= ===========
60         first shifter stage (``low_reg``)             507 ps
61         second shifter stage (``mid_reg``)            442 ps
62         frame register, placed fields and fill        153 ps
63         output register, through the CRC trees        221 ps
66         self-check's syndrome register                278 ps
each cycle ``report_acc_reg``                            930 ps
========== ============================================= ===========

The worst paths start at the table inputs, which the unit constraints time
like any other input at 15% of the period. The report's own shifter has
786 ps at 60. The same run on the packer of version 1.3 gave 110 ps into the
frame register and 217 ps into the output register, so the spread between
runs is larger than what the report adds.

Threshold-sum selector (mt_threshold_sel)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

At position 19 every cell is compared with its threshold and its energy is
turned into a 7-bit code. We then count, for each cell, the unselected cells
below it (a log-depth prefix count in two halves at positions 32 and 45) and
slide every selected code down by that count in six power-of-two steps at 46
and 47, so the codes end up packed in ascending address order without gaps.
The crossing number and the crossing's own error flags join at 58.

A flip in the count could lengthen the record, and the buffer would then
append more bits than the crossing has and, when nearly full, cut a later
record for it. A flip in the map could leave a record whose map and codes no
longer pair up. We therefore carry the count and the map in two chains that
check each other. The compare result is registered twice, in map_reg and
count_map_reg, which carry keep attributes so that synthesis does not merge
them. The prefix count, and with it the slide distances and the count, comes
from count_map_reg. The map, and the slide's valid bits, come from map_reg.
At 57 the record's count is the population count of packed_map_reg, taken
on the same edge that writes the map into the record, and length_reg takes
69 + 7 x packed_count_reg, the count chain's own count. cells_reg takes
packed_count_reg itself, the occupancy on which the automatic modes choose
between the record and the latents, so the choice needs no population count
of its own. The population count has the cycle to itself, since nothing else
follows it in that stage. The body of the record (count, map and codes),
length_reg and cells_reg are loaded at 57, a cycle ahead of the header, so that
the buffer can count the map in a cycle of its own. The crossing number and
the two error bits are only valid with the token at 58, so they follow in
crossing_reg, link_err_reg and strobe_err_reg, and the record port joins them
with the body. The header bits of record_reg itself are held at zero, which
keeps the record's layout in that register.

Without an upset the two chains agree and the length is 69 + 7 x count. A
flip in either chain, in the record's count or in length_reg leaves the count
and the length in disagreement, and the buffer then cuts the record to the
smaller of the two and flags it. For example, on a crossing with 23 cells
selected, a flip that sets bit 4 of map_reg for an unselected cell 4 gives a
map of 24 cells, while the count chain still counts 23. The record leaves the
selector with count 24 and length 230 (23 cells), and the buffer keeps 23
cells, the lowest 23 bits of the map, with the record's and the frame's
truncation flags set. A flip that clears a bit of count_reg gives count 23
and length 223 (22 cells) in the same way, and the record is cut to 22 cells
and flagged.

================ ========= ===== ==============================================
Register         Loaded at Chain Content
================ ========= ===== ==============================================
map_reg          19        map   cells selected
count_map_reg    19        count cells selected, copy for the prefix count
partial_reg      32        count unselected cells at or below each cell, after
                                 three of six levels
partial_map_reg  32        map
count_reg        45        count cells selected
distance_reg     45        count slide distance of each cell
slide_map_reg    45        map
half_count_reg   46        count
half_map_reg     46        map
packed_count_reg 47        count
packed_map_reg   47        map
record_reg       57        map   record body, count the population count of
                                 packed_map_reg
length_reg       57        count 69 + 7 x packed_count_reg
cells_reg        57        count packed_count_reg
crossing_reg     58              crossing number
link_err_reg     58              link error bit
strobe_err_reg   58              strobe error bit
================ ========= ===== ==============================================

======================= === ======== ===========================================
Port                    Dir Width    Use
======================= === ======== ===========================================
tok_valid               in  L+1
energy                  in  912      valid from position 19
cfg_threshold           in  576      select group, threshold i at 12i
crossing_number         in  12       valid from position 58
pack_link_err           in  1        seen with tok_valid[58]
pack_strobe_err         in  1
record                  out 405      the specification's record, bits above
                                     its length zero, valid from position 58
                                     but for bits 0 to 11, 19 and 20 (from 59)
record_length           out 9        69 + 7 x the count chain's count, equal
                                     to 69 + 7 x count without an upset,
                                     valid from position 58
record_cells            out 6        the count chain's count, valid from
                                     position 58
======================= === ======== ===========================================

Payload buffer (mt_payload_buffer)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The records of successive crossings form one bit stream. Full 64-bit rows are
kept in a 1R1W RAM of BUF_DEPTH x MAX_LINKS / 2 rows (rounded up, 78 at the
defaults) behind mt_ram_1r1w, and the partly filled tail row stays in a
register, because the RAM has no write mask. The stream never holds more than
BUF_DEPTH x P bits, which is less than the RAM, so the writer never reaches a
row that the reader still needs.

The decision for token n is made at position 58. In normal operation the
frame takes min(O, P) bits and record n gets the room BUF_DEPTH x P - O'. A
discard, an output link reset (pack_train), a training frame or another mode
make the frame take nothing and empty the queue first. We watch pack_train as
well as frame_training because a reset with a training count of zero makes no
training frame but still empties the queue.

The arithmetic of the decision on P (O - P and (BUF_DEPTH + 1) x P - O) reads
u_cap, a copy of cfg_buf_payload_cap loaded in every cycle, because a unit
input arrives late and carries hold padding, and the port leaves too little of
the cycle for a subtraction after a multiply. The port itself only feeds
BUF_DEPTH x P. The buffer group's copy for position 58 is loaded at the end of
the cycle in which the commit token is at 57, and tokens are at least 13
cycles apart, so u_cap equals P at every decision except that of a commit
that changes P, where it still holds the old value. That decision never needs
it. A commit that changes P in the mode or leaves the mode raises buf_discard
with tok_commit[57], so the frame takes nothing and record n gets
BUF_DEPTH x P of the new P. A commit that enters the mode finds the queue
empty, because the frames of the other mode emptied it, and an empty queue
counts as under P, which gives the same outcome. A commit that stays out of
the mode takes nothing in any case. The first decision after reset, with
u_cap still at zero, finds the queue empty as well.

The truncation flag owed by a discard is kept in u_pending_trunc across the
training frames and set in the first data frame, whatever its mode. An event
owes it only when the occupancy is not zero, so a commit that enters the mode
on an output link reset with a training count of zero leaves frame R
unflagged. A training frame in threshold-sum mode always owes it, since its
own record is dropped. A commit on a training frame needs nothing special,
because the buffer group takes the new mode and P at position 58 of the target
token, as on any other crossing.

At 59 the payload, pointer and flag are registered, the read pointer moves and
the boundary list drops the record starts that the frame took. At 60 the
occupancy and the write pointer move by the length of record n after the cut,
and at 61 the record itself is cut to the cells that fit.

The cells kept of record n (u_cut) are the smallest of five bounds: the
population count of the record's map as the buffer receives it, the record's
count field, the cells that record_length gives, 48, and the cells that fit
the free space. The selector writes its own count of the map into the count
field and takes the length from its separate count chain, and we count the
map once more, so an upset in either chain, in the record register's count
or in its map raises or lowers only one of the first three, and taking the
smallest never appends more than the crossing's record. The bound of 48 keeps
the tail sum and the row count within the 405 bits they are sized for,
whatever the selector hands over. Each bound is a thermometer of 48 bits, bit
k - 1 set when k cells pass (map count >= k, count >= k, record_length >=
69 + 7k, free >= 69 + 7k), and the width of 48 is itself the fifth bound. The
smallest bound is then the AND of the four thermometers and the cut is its
top edge, with no adder in the way.

The map is counted at 58 in mt_record_check, from the record that the
selector now presents a cycle ahead of its header, and the count is
registered (map_count_reg). At 59 only its thermometer and a 6-bit equality
with the count field remain, beside the other thermometers. The record's own
flag (cut_short in u_cut) is set when the free space cut the record, when
record_length differs from 69 + 7 x count, or when the map count differs
from the count, because then the map and codes may no longer pair up. The
length compare is a 9-bit add and an equality, so neither compare adds a
cycle. The frame's flag takes the same bit, and the cut of mt_record_cut then
keeps the map's lowest set bits up to the cut, as for a record cut to its
room. For example, with 300 bits free, a record of 23 cells (230 bits) whose
count an upset has raised to 55 gives thermometers of 23, 48, 23, 48 and 33
cells, so 23 cells are kept, and the record and its frame are flagged
because 69 + 7 x 55 is not 230. If instead a map bit of the selector's record
register is cleared after the selector counted it, the map count is 22, the
record is cut to 22 cells and flagged. With 200 bits free and no upset the
free space allows 18 cells, so the record is cut to 18 and flagged.

map_count_reg is a datapath register like the record. A flip in it only
lowers a bound or flags a record whose three values agree, in its own
crossing. The map is counted as it stands at 58. A flip of the selector's
record register from 59 on is not seen by the count, and the record then
leaves as that register holds it, unflagged if its count and length still
agree (Mountaintop-CONC, "Known issues").

The count that mt_record_cut writes into the record is the cut itself, and it
clears the map past that many cells and the codes from that slot up, so the
record in the stream is exactly as long as its count says. The length that
moves the occupancy and the write pointer and sets the rows to write comes
from u_cut as well, which is voted. Past the port only data registers hold
the record (the rank and cut registers of mt_record_cut, the append shifters
and the tail row), and a flip in one of them spoils bits of the record but
never its length.

The frame is due only two cycles after the decision, so its bits are fetched
during positions 47 to 57. The bits queued ahead of record n-1 are read from
the RAM, up to eight rows at one a cycle, and aligned by a 128-to-64 funnel
shifter. The row that was the tail before record n-1 arrived comes from a copy
of the tail register. Record n-1 is never read back: it is shifted straight
from its cut register to its place in the window in three stages, while a
second shifter aligns it to the write pointer and its full rows are written
at positions 52 to 58. The decision then only masks the window to the bits
taken. For example, with P = 80, 30 bits queued ahead of record n-1 and a
record n-1 of 118 bits, frame n takes the 30 old bits and the first 50 bits of
record n-1, and its pointer is 30.

In modes 6 and 7 the buffer queues nothing. The decision at 58 treats them
like any mode other than threshold-sum, so a commit into them discards the
queue and their frames take no stream bits. Instead, record n goes whole into
the payload of frame n at 59, the cycle in which the selector's header joins
the record. Four things are formed at 59, all from the record's registers,
map_count_reg and the buffer group:

* the choice, record_cells <= cfg_buf_auto_max_cells, a 6-bit compare;
* the checks, the two compares of threshold-sum mode (count and length, count
  and map count) and record_length > cfg_buf_payload_cap;
* a mask of the bits below record_length, from the same kind of thermometer
  as the take mask;
* the payload select between the masked record and its header alone (crossing
  number, link and strobe bits, count 0, empty map and bit 18 set).

payload_reg loads the select in the automatic modes and the masked window in
every other mode, and record_reg and record_cut_reg load the choice and the
result of the checks. The packer reads all three at 60. The checks can only
fail after an upset, because the table check keeps P at or above 69 + 7 x
AUTO_MAX_CELLS, so a chosen record always fits. The choice, the mask and the
two flops are datapath like the record, not triplicated, and a flip in one of
them spoils its own frame only. The mask keeps a bit flipped above the
record's length out of the frame, and the header select keeps a record that
is too long for P inside the payload field.

For example, with AUTO_MAX_CELLS 3 and P = 104, a crossing with two cells
gives a record of 83 bits, buf_record high and buf_record_cut low. If a flip
raises its count to 6, the length of 83 no longer agrees with 69 + 7 x 6, and
the frame carries the 69-bit header with bit 18 set and buf_record_cut high.

The map count is there for a flip that the selector cannot see. The selector
writes the population count of its map into the record on the same edge as
the map, so a map bit flipped in its record register after that edge leaves
the count field and the length in agreement. In the example above, a flip
that sets a third map bit keeps count 2 and length 83, while the map now holds
three cells. The map count of 3 then disagrees with the count field, and the
frame again carries the header alone with buf_record_cut high.

mt_population_count reduces the map by columns, each level of full adders
turning three bits of a column into one there and one in the next column up,
and delivers a save and a carry row after seven levels (a tree of whole rows
would take nine). Their 6-bit sum is map_count_reg. Both rows wrap at 64,
which is harmless because the map holds at most 48 cells. In version 1.4 the
count and its compare sat at 59 in front of the 407-bit select, and that path
missed setup at WC in a trial layout, which is why the count now has its own
cycle.

The list of record starts lives in mt_record_bounds, the cut of a record in
mt_record_cut, and the map count, the bounds of the cut and the whole record
of modes 6 and 7 in mt_record_check (with mt_population_count), all below the
buffer. Control state is triplicated, each register an mt_tmr_reg.
Widths are at the defaults.

=================== ===== =====================================================
Register            Width Content
=================== ===== =====================================================
u_occupancy         13    bits queued (O)
u_head              13    read pointer, RAM row and bit offset
u_tail              13    write pointer, RAM row and bit offset
u_append            16    old tail row and offset, full rows owed by record n-1
u_decision          38    frame share, O', room, normal, append, frame flag
u_cut               7     cells kept of record n (at most 48), record cut
u_pending_trunc     1     flag owed across training to the first data frame
u_discard_seen      1     buf_discard, one cycle later
u_cap               9     cfg_buf_payload_cap, one cycle later
u_bounds            14 x  start offsets of the records not yet reached by a
                    12    frame, with head and push index
u_write_row         7     RAM row of the next row write of record n-1
=================== ===== =====================================================

The fetch steps its own copies of the read pointer and offset. They are loaded
from the triplicated state every slot, so an upset in one spoils a single
frame. The row writes step their own row in u_write_row, loaded from u_append
at position 51, so that the RAM's address fanout hangs on its own voter and
not on u_append. A plain copy would not do here. A flip in it sends the rest
of record n-1 onto the rows of older records still queued, and a second copy
that only stops the writes on a mismatch still loses the bits of record n-2
that share the first row. Both row pointers are cleared by reset and step to
row 0 from the last row or from any value past it, because the RAM's row count
(78 at the defaults) does not fill its address. The RAM wrapper's flop array
takes no read or write past its last row either.

The first row written holds the end of record n-2 from the tail register below
append_off and record n-1 above it. It is a select between the two, not an OR,
so a bit flipped in the append shifters below append_off never reaches record
n-2.

======================= === ========= ==========================================
Port                    Dir Width     Use
======================= === ========= ==========================================
tok_valid               in  L+1
cfg_buf_mode            in  3         buffer group
cfg_buf_payload_cap     in  9         buffer group, P
cfg_buf_auto_max_cells  in  6         buffer group, AUTO_MAX_CELLS
buf_discard             in  1         from the radiation unit, with
                                      tok_commit[57]
pack_train              in  1         token at 58 carries an output link reset
frame_training          in  1         from the packer, with tok_valid[58]
record                  in  405       from the selector, body from position
                                      58, header from 59
record_length           in  9         the length that the record's count must
                                      agree with
record_cells            in  6         the count chain's count, read in modes
                                      6 and 7
buf_payload             out PAYLOAD_W valid from position 60, zero from the
                                      bits taken up, or the whole record in
                                      modes 6 and 7
buf_pointer             out 9         record pointer, 0x1FF for none
buf_trunc               out 1         truncation flag of the frame
buf_record              out 1         the record was chosen (modes 6 and 7)
buf_record_cut          out 1         the record left as its header alone
upset                   out 1
======================= === ========= ==========================================

Parameters MAX_LINKS and BUF_DEPTH set the RAM size. PAYLOAD_W
(MT_BUF_PAYLOAD_W) is the wider of two payloads: the stream's next to the
record pointer, min(32 MAX_LINKS - 9, 511), and a whole record's next to the
mode and flags fields, min(32 MAX_LINKS - 7, 511, 405). That gives 407 at the
defaults, 121 at four links and 439 at fourteen. The RAM, the fetch window and
the take mask are sized for the stream's width only. The packer reads the five
outputs at position 60. In mt_conc the buffer's upset output is ORed with the
packer's into one bit of upset_control, because the configuration unit counts
a cycle with any of those bits high as one event.

Snapshot buffer (mt_snapshot)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The snapshot buffer writes one crossing of its source per entry into a
one-port RAM of 128 rows of 64 bits (mt_ram_1rw), entry e in rows 8e to
8e + 7, one row a cycle. Its row schedule runs straight off the token line:
an input entry takes rows 0 to 5 from ``tok_valid[1]`` to ``tok_valid[6]``
and row 7 with ``tok_valid[7]``, and an output entry takes rows 0 to 7 from
four to eleven cycles after m_link_strobe, through a voted 11-bit age line of
its own, since the token line ends at position 64. The source of the run picks
one of the two one-hot schedules, and an AND-OR over the eight rows gives the
write data and the row index, with the ring pointer above it as the entry.

================================ === ============ =============================
Port                             Dir Width        Use
================================ === ============ =============================
tok_valid                        in  L+1          positions 0 to 7 and 58
tok_crossing_reset, cnum_next    in  1, 12        taken at position 0 as the
                                                  token's crossing number
link_error                       in  12           from the aligner, valid from
                                                  position 4
captured_word                    in  384          from the aligner, valid from
                                                  position 1
captured_valid                   in  1            as captured_word
captured_parity_fail             in  12           as captured_word
captured_predict_fail            in  12           as captured_word
m_link_data, m_link_strobe       in  MAX_LINKS*32 the packer's output
frame_training                   in  1            with tok_valid[58]
frame_event                      in  5            pulses at S + 4
frame_crossing                   in  12           valid from S to S + 12
cfg_snapshot_source, _trigger,   in  1, 7, 4, 12  live settings, read at the
_post, _crossing                                  arm
snapshot_arm, _trigger, _stop    in  1 each       pulses in the cycle the
                                                  SNAPSHOT_CTRL write is
                                                  applied
snapshot_win_read                in  1            read the row of
                                                  snapshot_win_addr now
snapshot_win_addr                in  11           entry in 10:7, byte in 6:0
snapshot_win_rdata               out 8            the byte, from the cycle
                                                  after the read, held
snapshot_status                  out 5            SNAPSHOT_STATUS
snapshot_trigger_entry           out 4
snapshot_valid                   out 5
snapshot_next                    out 4            ring pointer
snapshot_trigger_crossing        out 12
snapshot_upset                   out 1            mismatch of the voted state,
                                                  region 3
================================ === ============ =============================

The run state is held in four mt_tmr_reg, reset to 0:

====================== ===== ==================================================
Register               Width Content
====================== ===== ==================================================
``u_run_state``        25    armed, triggered, done, the two refused bits, the
                             pending manual trigger, the entry in progress,
                             ring pointer, valid count, trigger entry and the
                             post entries still owed
``u_trigger_crossing`` 12    crossing number of the trigger entry
``u_settings``         24    source, trigger kinds, post count and crossing,
                             copied at the arm
``u_frame_age``        11    bit k high in cycle S + k
====================== ===== ==================================================

The first row of an entry opens it when the buffer is armed in that cycle, so
an arm in the same cycle as row 0 does not catch that entry. The later rows
are written only while the entry stays open. The entry closes with its last
row, and in that cycle we advance the pointer, count the entry and settle the
trigger, and only then apply arm, trigger and stop, so a stop in the last row's
cycle keeps the entry and a stop in any earlier row leaves it empty.

The trigger kinds are decided one cycle or more before the entry ends and kept
in ``hit_reg``, a datapath flop like the other per-crossing values
(``input_crossing_reg``, the training flag and the frame flags). For input
words that is cycle 6, when the token's link errors are out, and for output
frames S + 4, with frame_event. The entry end then only ORs ``hit_reg`` with
the pending manual trigger. The training flag of the next frame leaves the
packer four cycles before row 7 of this frame is written, so we hold the flag
twice, once at position 58 and again at the strobe.

A window read takes the port only while the buffer is not armed, and rows are
written only while it is armed, so the two never meet and the read needs no
arbitration. In the read cycle we register the byte lane and an 8-bit mask,
which is zero for a refused read, for an entry outside the valid ones and for
bits that the entry's layout does not name. The byte leaves as the lane of
the RAM output ANDed with the mask, and the RAM holds its output until the
next read. Row 6 of an input entry is never written, so the mask rather than
the RAM gives its zeros. An entry is valid when (SNAPSHOT_NEXT - 1 - e) mod
16 is below SNAPSHOT_VALID. For example, with the pointer at 7 and 16 valid
entries every entry reads back, while with the pointer at 3 and 3 valid
entries only entries 0 to 2 do.

The RAM words are neither reset nor protected. In mt_conc the snapshot's
upset output joins the packer's and the payload buffer's in one bit of
upset_control.

Configuration and radiation unit (mt_cfg_rad)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

======================= === ======== ===========================================
Port                    Dir Width    Use
======================= === ======== ===========================================
i2c_scl, i2c_sda_in     in  1 each   I2C pins
i2c_addr                in  3
i2c_sda_oe              out 1
tok_valid, tok_commit   in  L+1 each
phase                   in  4        writes are applied at phase 3 to 9 only
cnum_next               in  12
tok_crossing_reset      in  1
commit_fire             out 1        combinational, in cycle 0 of the target
ev_strobe_err           in  1        counter events
ev_fcmd_invalid         in  1
ev_off_wrap             in  1
ev_tag_mismatch         in  1
frame_event             in  5        frame counter events from the packer, one
                                     cycle each, in FRAME_COUNTER_CLEAR bit
                                     order
link_locked             in  12       status
phase_locked            in  1
orbit_count             in  8
upset_control           in  4        upset outputs of the reset
                                     synchronizer, time base, aligner, and
                                     packer with payload buffer
cfg_*                   out          every active copy listed above
cfg_conv_topology       out 1        conv group, MODE is 5 or 7, used from
                                     position 37
cfg_dense_topology      out 1        dense group, MODE is 5 or 7, used from
                                     position 49
cfg_buf_mode            out 3        buffer group, used from position 58
cfg_buf_payload_cap     out 9
cfg_buf_auto_max_cells  out 6        buffer group, AUTO_MAX_CELLS
buf_discard             out 1        with tok_commit[57] when the commit
                                     leaves the threshold-sum mode or keeps
                                     it and changes P or the field table
upset                   out 1        this unit's own control-state mismatches
upset_report            out 4        regions with a mismatch two cycles
                                     before, one bit per region, to the packer
======================= === ======== ===========================================

Parameters MAX_LINKS, BUF_DEPTH and ACC_W are readable as registers.

The two encoder topologies share the weight bits, so the convolution and dense
engines must know which one the weights of a crossing belong to. We give each
of their groups one more mt_dice_bit, loaded with (MODE == 5 or 7) together
with the group's weights. The conv engine therefore switches to topology B at
position 37 of the commit's target token and the dense unit at position 49,
each on the crossing whose weights change, while the packer takes the new MODE
at 58. The bit sits in its group's row of cells, so the group's mismatch and
UPSET_CONFIG_COUNT cover it like any weight bit. It resets to 0, because MODE
resets to the encoder (mode 0).

The shadow check (mt_cfg_check) takes two registered stages. The first forms
the end bit of every field, the pairwise overlaps, the range tests and the
payload rule, and the second reduces them to the six CHECK_STATUS bits, which
settle by phase 12. The payload rule asks for the payload field and for the
mode's width W within P. Modes 0 and 5 both have W = 16 LW, and both also need
the mode field enabled, because their payloads have the same layout and only
the mode field tells the back end which network made the latents. Without
that rule a commit to mode 5 that is delayed or rejected would leave frames of
one network read as the other's. For example, the reset table with the mode
field disabled reads CHECK_STATUS 0x10 in mode 0 and in mode 5, and the same
table in best-choice with N = 6 reads 0x00.

Modes 6 and 7 have W = 16 LW too and need the mode field as well. They also
need the flags field, and 69 + 7 x AUTO_MAX_CELLS within P, which costs a
multiply by the constant 7 and a 10-bit compare in the first stage.
AUTO_MAX_CELLS above 48 sets bit 1 in these modes only. The reset table reads
0x00 in mode 6 with AUTO_MAX_CELLS 0 or 1, and 0x10 with 2, whose record of
83 bits is longer than P = 80. Every code names a mode in this release, so bit
0 stays 0 unless a build closes a mode in MT_MODES_PROVIDED.

AUTO_MAX_CELLS sits in the settings page at 0x0130, in the buffer group only,
since the buffer alone makes the choice. The queue discard compares the buffer
group's mode with threshold-sum and nothing else, and it looks at P and the
field table but not at AUTO_MAX_CELLS. A commit from threshold-sum to mode 5,
6 or 7 therefore discards the queue as any other exit does, and one that
changes only AUTO_MAX_CELLS discards nothing.

The frame CRC is field kind 7. Its entry cannot follow the other seven at
0x012E, where PAYLOAD_CAP is, so it has the bytes 0x0132 and 0x0133 of the
settings page in the layout of the others (start bits 7:0, then start bit 8 in
bit 0 and the enable in bit 7), and it resets to start 0, disabled. Only
mt_cfg_regs knows that address. Everywhere else the CRC is entry 7 of the
field arrays, so the shadow, the pack group's copy (its only active copy), the
check and the discard's table compare take it like the other entries.
Because the discard looks at every start and enable, a threshold-sum commit
that only enables or moves the CRC field discards the queue.

The check gives the CRC field a width of 16 and puts it through the overlap and
link rules (bits 2 and 3) like any enabled field. The first stage also tests
the low four start bits of an enabled CRC field, and the second stage turns
that into bit 5. A disabled CRC field is not checked, and no mode needs one.
For example, the reset table with the CRC enabled at 120 reads 0x28 on four
links (past the links and off a multiple of 16), and the same table reads 0x00
with the CRC at 128 on five links.

The upset report is field kind 8, with its entry at 0x0134 and 0x0135, right
behind the CRC entry and in the same layout. It resets to start 0, disabled,
and like the CRC it is entry 8 of the field arrays everywhere but in
mt_cfg_regs, so it lives in the shadow and in the pack group's copy and takes
part in the discard's table compare. The settings page now ends at 0x0135. The
check gives the field a width of 4 and puts it through the overlap and link
rules only, from any start bit. Nine fields make 36 pair tests in the first
stage, all side by side with the depth of one, and their OR in the second
stage is six levels of two-input gates. In a synthesis of the unit alone at
the slow corner the first stage keeps 499 ps of the 1,923 ps period (551 ps
with eight fields), and the second stage about 1.1 ns. For example, on the
reset table with four links the report reads 0x04 at 33 (over the sum and the
payload), 0x00 at 124 (ending on the last link bit) and 0x08 at 125. With a
record pointer enabled at 119 it reads 0x0C at 126.

Mismatches reach the report over the same two registered OR stages that feed
the upset counters, one bit per region. Region 0 (configuration) takes the
existing per-block stage ``u_config_block``, so bit 0 of the second stage has
the same D as ``u_config_upset``. Regions 1 to 3 get a stage 1 of their own,
``u_region_upset``, which ORs the upset_control bits of each region. Region 3
also takes this unit's own ``upset``, which includes the mismatch outputs of
both report registers, so a flip in the report path reports itself in region
3 like any other control register of the unit.

======================= ===== ===============================================
Register                Width Content
======================= ===== ===============================================
``u_region_upset``      3     regions 1 to 3 in bits 0 to 2: reset
                              synchronizer or time base, aligner, packer or
                              payload buffer or this unit
``u_report_upset``      4     stage 2, drives upset_report, bit r is region r
======================= ===== ===============================================

Both are mt_tmr_reg, reset to 0, refreshed every cycle. A mismatch in cycle t
is high on upset_report in cycle t + 2 and on nothing else, and the packer's
accumulator adds one more cycle (MT_REPORT_DELAY). For example, a flip of one
copy of a gain's active cell that the edge at the end of cycle 1000 sees sets
bit 0 in cycle 1002, and an aligner mismatch in the same cycle sets bit 2
beside it. UPSET_CONFIG_COUNT and UPSET_CONTROL_COUNT keep their paths and
timing, so each such flip is also counted once as before. The reset
synchronizer's masking after reset lies in mt_reset_sync, so this unit takes
upset_control[0] as it comes.

The five frame counters are a second instance of mt_event_counters, with
COUNT_W 16 where the event counters keep 8. They count the packer's
``frame_event`` pulses in the cycle they are high, so a read sees the new value
from the next cycle on. FRAME_COUNTER_CLEAR (0x0027) is decoded beside
COUNTER_CLEAR and goes through the same write path, so its clear is applied
at phase 3 to 9 outside a commit window and wins over an event in its cycle.

A count of 16 bits is read over I2C one byte at a time and can move between
the two bytes. We therefore keep its high byte when its low byte is read. In
the cycle in which the I2C target takes a byte from the bank (``read_take``,
a port of mt_i2c_target) at a counter's even address, mt_cfg_regs loads
bits 15:8 of the same count into that counter's capture register. The odd
address always reads the capture register, never the live count. For example,
with a count of 0x01FF and an event in the cycle the low byte is taken, the
two reads give 0xFF and 0x01, and the next pair gives 0x00 and 0x02. A high
byte read alone gives what the last low byte read left (0 after reset), and a
clear leaves the capture register alone.

============================================= ===== ===========================
Register                                      Width Content
============================================= ===== ===========================
``u_frame_counters.g_counter[i].u_count``     16    frame count i, saturating at
                                                    65,535
``u_regs.g_capture[i].u_capture``             8     high byte of count i, taken
                                                    with the low byte
============================================= ===== ===========================

Both are mt_tmr_reg, reset to 0, and their mismatches join the control-state
upset count (UPSET_CONTROL_COUNT) like those of the other counters.

The I2C target (mt_i2c_target) samples SCL and SDA through a two-flop
synchronizer and a glitch filter that takes a new level after three equal
samples, so an edge at the pin in cycle c is acted on in cycle c + 5. The
synchronizer has no reset and keeps sampling the pins while the core is in
reset. The filter is reset to an idle bus, and on the two clock edges after
reset every stage of it is loaded with the synchronizer output, under a
two-bit voted register that counts those edges. With r the cycle in which
rst_n rises at the pin, the second load holds the sample taken at the end of
r + 1, and the filter starts from the bus as it was then. A START whose SDA
falls in r + 1 or earlier is already inside that sample and makes no
condition, while one that falls in r + 2 steps away from it and is acted on in
r + 7, as any later START. We load the filter instead of only resetting it
because a filter reset to an idle bus sees SDA already low at reset exit as a
falling edge and takes a START that came during reset.

Pattern group, test registers and windows
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

Version 1.5 adds three modules below mt_cfg_rad, so that mt_cfg_regs keeps
only the shadow bank and its write path. The pattern settings (0x0138 to
0x013C) are five more bytes of the settings page in mt_cfg_regs, and
PATTERN_LENGTH joins the range test of the shadow check, where a code above 4
sets CHECK_STATUS bit 1 and so rejects the whole commit. mt_cfg_regs now
hands apply_valid and apply_addr out with apply_data, so the new modules
decode their writes from the same applied write as every other register.

================================ === ======== =================================
Port                             Dir Width    Use
================================ === ======== =================================
cfg_pattern_source               out 12       pattern group, also the capture
                                              select of the aligner
cfg_pattern_length               out 3        code c for 2^c entries
cfg_pattern_slip                 out 5
cfg_pattern_header               out 1
cfg_pattern_tag_offset           out 4        the pattern group's TAG_OFFSET
pattern_copy                     out 1        cycle 1 of the target token
pattern_restart                  out 12       with pattern_copy, links to
                                              restart
pattern_win_read                 out 1        row request in cycle c + 5
pattern_win_write                out 1        byte write in the apply cycle
pattern_win_addr                 out 10       {entry, word, byte}
pattern_win_wdata                out 8
pattern_win_rdata                in  8        from the cycle after the read
gen_error_event                  in  1        GEN_ERROR_COUNT event
cfg_snapshot_source              out 1        snapshot settings, live
cfg_snapshot_trigger             out 7
cfg_snapshot_post                out 4
cfg_snapshot_crossing            out 12
snapshot_arm, snapshot_trigger,  out 1 each   SNAPSHOT_CTRL bits 0 to 2 in
snapshot_stop                                 the apply cycle
snapshot_win_read                out 1        row request in cycle c + 5
snapshot_win_addr                out 11       {entry, byte}
snapshot_win_rdata               in  8        from the cycle after the read
snapshot_status,                 in           read back as SNAPSHOT_STATUS to
snapshot_trigger_entry,                       SNAPSHOT_TRIG_CROSSING_HI
snapshot_valid, snapshot_next,
snapshot_trigger_crossing
================================ === ======== =================================

mt_cfg_pattern holds the pattern group, a row of 25 mt_dice_bit cells
(PATTERN_SOURCE, PATTERN_LENGTH, PATTERN_SLIP, PATTERN_HEADER and the group's
own copy of TAG_OFFSET). It loads with the commit token at position 0, that is
at the edge that ends cycle 0 of the target token T, so the generator and the
capture select see the new values from cycle 1. The restart mask has to
compare the shadow with the old copy, which only exists in that load cycle, so
we form it there and register it together with the load into pattern_copy and
pattern_restart (mt_tmr_reg, region 3). Both are therefore high in cycle 1 of
T, the first cycle that sees the new copy. A link restarts when its source bit
changes, or when it selects the generator after the commit and PATTERN_SLIP
changes. For example, a commit that adds link 10 to link 3 on the generator
and changes the slip gives pattern_restart 0x408, and one that changes only
PATTERN_LENGTH or PATTERN_HEADER gives a copy pulse with pattern_restart 0.

mt_cfg_test_regs holds the registers of the two test units. The snapshot
settings (0x0048 to 0x004C) are mt_dice_bit rows written directly by the
applied write, with no shadow or commit, because the snapshot reads them at
its arm. Their mismatch joins the first configuration OR stage next to the
pattern group's, so both report in region 0 and count in UPSET_CONFIG_COUNT.
A write of SNAPSHOT_CTRL gives one pulse per written bit in the apply cycle
and reads back 0. GEN_ERROR_COUNT is an mt_event_counters instance of its own
(cleared by COUNTER_CLEAR bit 6), and PATTERN_STATUS bit 1 is an mt_tmr_reg
that a refusal sets and COUNTER_CLEAR bit 7 clears, the clear winning in a
cycle that has both. PATTERN_STATUS bit 0 is the OR of the pattern group's
PATTERN_SOURCE. The snapshot status bytes are the snapshot's outputs as they
are.

mt_cfg_windows routes the two windows. A byte to be read is taken by the I2C
target in cycle c + 6, and the RAMs answer one cycle after the request, so the
target exports read_ahead, its read_take_next, in cycle c + 5. The register
pointer already holds the byte's address then, because it moves only after a
take or a written byte. In that cycle a mapped pattern address (offset 0 to 47
within its 64 bytes) sends pattern_win_read when the generator does not own
the memory, and is refused otherwise. A snapshot address always sends
snapshot_win_read, since the snapshot judges its own refusal. A two-bit
mt_tmr_reg (region 3) remembers which window was served, and in c + 6 the
returned byte replaces the register bank's byte on read_data. An unmapped or
refused pattern byte reads 0, because the bank reads 0 on those pages. Window
writes take the ordinary write path and are therefore held outside phase 3 to
9 and commit windows. A pattern write is judged in its apply cycle, which is
also when pattern_win_write is sent, and a snapshot window write is dropped.
The read request and a write share pattern_win_addr. They never meet, because
the I2C timing keeps any applied write at least a byte time away from a
read-ahead.
