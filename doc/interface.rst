Mountaintop-CONC interface specification
========================================

Mountaintop-CONC takes twelve input link words of one bunch crossing, aligns and
calibrates the 48 trigger cells they carry, and sends one output frame per
crossing on up to MAX_LINKS output links. The core runs on one 520 MHz clock,
so a 40 MHz crossing owns a slot of 13 cycles. Every crossing travels as a
token down a fixed pipeline and its frame leaves exactly L = 64 cycles after the
strobe that brought it in, in every mode and after every reset or realignment.

This document says what is seen at the ports and registers, fully enough to
verify the block from. The shared constants named here in capitals live in
``rtl/include/mt_defs.vh`` and in the register header
``sw/include/mt_conc_regs.h``.

Parameters
----------

=========== ========= ======= ==================================================
Parameter   Range     Default Meaning
=========== ========= ======= ==================================================
MAX_LINKS   4 to 14   13      output links built; 1 to MAX_LINKS are enabled
ACC_W       14 to 24  16      signed width of the convolution and dense sums
BUF_DEPTH   4 to 16   12      payload buffer depth, in crossings of drain
=========== ========= ======= ==================================================

Every sum of topology A fits 14 signed bits, so every ACC_W in range gives the
same outputs in the modes 0 to 4 and 6. The sums of topology B (modes 5 and 7)
can exceed that and are clamped to ACC_W (see "Convolution"), so B's latents
can depend on ACC_W.

Ports
-----

============== ===== ============== ===============================================
Port           Dir   Width          Use
============== ===== ============== ===============================================
clk            in    1              core clock, 520 MHz
rst_n          in    1              chip reset, active low, asynchronous assertion
s_link_data    in    12 x 32        input link words, link j in bits 32j+31:32j
s_link_strobe  in    1              crossing strobe, one cycle in every 13
s_fast_cmd     in    8              fast-command word
i2c_scl        in    1              I2C clock, asynchronous to clk
i2c_sda_in     in    1              I2C data as seen on the pin
i2c_sda_oe     out   1              pulls SDA low while high (open drain)
i2c_addr       in    3              low bits of the I2C target address, static
m_link_data    out   MAX_LINKS x 32 output words, link k in bits 32k+31:32k
m_link_strobe  out   1              first cycle of each output frame
============== ===== ============== ===============================================

Timing at the ports
~~~~~~~~~~~~~~~~~~~

s_link_data and s_fast_cmd are sampled only in a cycle with s_link_strobe high.
Outside such a cycle their value is never used.

Cycle numbers below count from the strobe cycle of a crossing, which is cycle 0
of its token. m_link_strobe is high in cycle L = 64 for one cycle, and
m_link_data holds that crossing's frame from cycle 64 to cycle 76, that is,
until the next frame replaces it. Before the first frame after reset,
m_link_data is zero and m_link_strobe low.

Reset
~~~~~

rst_n is asserted asynchronously and released through a synchronizer built of
three voted two-flop chains. The core leaves reset on the second rising edge of
clk that samples rst_n high; call the cycle after that edge the first cycle
after reset. Every control flop and every output register of the block is reset
synchronously. Datapath registers have no reset, because the first token that
uses one overwrites it, so nothing depends on the state at power-up.

A reset returns every register to the reset value given in the register map,
unlocks the slot phase and all links, clears all counters, drops an armed
commit, and idles the I2C target. Every flop is reset on a clock edge, so the
outputs are known from the second rising edge of clk after rst_n falls. The
one exception is i2c_sda_oe, which goes low as soon as rst_n falls (see I2C
target). While the core is in reset, strobes are
ignored, the I2C target does not acknowledge and i2c_sda_oe is low. A strobe
or an I2C START in the first cycle after reset is taken like any later one,
and an I2C START before it is not (see I2C target for its cycle at the pins).
There is one clock domain, so this reset is the only one.

Input words and alignment
-------------------------

Each input link delivers a 32-bit word per crossing, received most significant
bit first. An aligned word holds:

========= ============================================================
Bits      Content
========= ============================================================
31        alignment marker, 1 in every header
30:28     tag, the three low bits of the front end's crossing number
27:21     charge code of cell 4j
20:14     charge code of cell 4j+1
13:7      charge code of cell 4j+2
6:0       charge code of cell 4j+3
========= ============================================================

A charge code is {e[3:0], m[2:0]}. Its value is m when e is 0 and
(8 + m) << (e - 1) otherwise, so at most 245,760.

The deserializer word boundary may be off by any of 32 bit positions. The port
contract is that crossing n's word always ends in the deserializer word
presented with strobe n. With cur the word captured for this crossing's token
and prev the word captured for the previous token, the word at offset k (0 to
31) is bits 31+k:k of the 64-bit value {prev, cur}. Offset 0 selects cur
whole. Words are captured only when a token starts (a strobe that locks or
relocks the phase starts none), and the captured words are zero after reset.

Qualifying offsets
~~~~~~~~~~~~~~~~~~

Every crossing, each link is searched at all 32 offsets. Offset k qualifies on a
crossing when all three of these hold:

* the word at offset k has its marker set,
* its tag follows the tag of the word at offset k one crossing earlier,
* every captured word that these two words are cut from is valid.

A tag t follows t' when t = (t' + 1) mod 8, or when t = 0 and t' = 3 (the
front end's counter wraps from 3563 to 0). Any other pair fails, so a steady
pattern never qualifies.

Each captured word carries a valid bit. A word is valid when it was captured
at the start of a token with s_link_strobe high, that is, at phase 0 of a real
crossing. The zero words held after reset are not valid, and neither is the
zero word captured for a crossing without a strobe at its phase 0. The valid
bits are cleared by reset, and those of prev and prev2 by a restart onto a
new stream (see Commit of the pattern group). An input link reset or a
crossing reset leaves them alone, and a locking or relocking strobe captures
nothing, so it changes no valid bit either.

With cur, prev and prev2 the words captured for this crossing's token and for
the two tokens before it, the offsets read these words:

======= ============================ ============================= ================
Offset  Word at offset k             Word one crossing earlier     Valid words
======= ============================ ============================= ================
0       cur                          prev                          cur, prev
1 to 31 bits 31+k:k of {prev, cur}   bits 31+k:k of {prev2, prev}  cur, prev, prev2
======= ============================ ============================= ================

The rule goes by whole words, not by the bits that hold the marker and the
tags. Offset 1 needs prev2 valid although both of its headers lie in cur and
prev, and offset 31 needs cur valid although both of its headers lie in prev
and prev2.

For example, if reset is followed by tokens whose words are all captured with
a strobe, the first valid word is that of the first token (crossing c0).
Offset 0 can qualify from crossing c0 + 1 on, and offsets 1 to 31 from c0 + 2
on. A missing strobe on crossing m makes its word invalid, so no offset
qualifies on m, offset 0 qualifies again from m + 2 and offsets 1 to 31 from
m + 3.

Lock and loss
~~~~~~~~~~~~~

Each link has a lock flag, a lock offset, a loss count, a quiet count (0 to 3)
and one run counter per offset (0 to 7, saturating). LOCK_N (1 to 7) and
LOSS_N (2 to 7) are configuration fields.

The run counters count on every crossing, whether the link is locked or not.
A crossing is counted only when all three captured words (cur, prev and
prev2, see Qualifying offsets) are valid, so that every offset can qualify on
it and every run starts on the same crossing. A counted crossing sets the run
counter of every offset that qualifies to one more than before, and that of
every other offset to 0. Any other crossing sets every run counter to 0.

While a link is not locked, a counted crossing is quiet when one offset's run
counter is higher than that of every other offset and no other offset's run
counter is 2 or more. That offset leads the crossing. The quiet count holds
the number of quiet crossings in a row led by one offset, up to 3. A quiet
crossing led by the offset that led the crossing before it adds one to the
count. A quiet crossing after a crossing that was not quiet, or led by
another offset, sets it to 1, and any crossing that is not quiet, counted or
not, sets it to 0. The link locks to the leader on a crossing on which the
quiet count has reached 3 and the leader's run counter has reached LOCK_N,
so this crossing and the two before it are quiet and led by the offset it
locks to. It clears its loss count and its quiet count, and this crossing is
already delivered from the new offset. Until then the link gives zero cells
and, when enabled, the link error flag.

The three quiet crossings with one leader keep a copy of the header in the
payload from winning over the header. While two offsets qualify on the same
crossings they share the highest run, or both have runs of 2 or more, so no
crossing is quiet. Another offset can lead the quiet crossings c - 2, c - 1
and c only while the header's run counter is at most 1 on all three. That
needs a header failure on c - 1 or c, and one on c - 2 or c - 1. A single
failure on c - 1 is not enough either: the header's run on c - 2 is then at
most 1 only after a failure on c - 3 or c - 2, or when c - 2 is the first
counted crossing of the search, and there the other offset leads only if the
header fails on it. So another offset wins the search only when the header
fails on two crossings within three counted crossings in a row. A header
that never does is never lost to a copy, whether the copy follows on every
crossing, misses crossings or starts to follow late: the link locks to the
header or stays unlocked and flagged. In random payload some other offset
often qualifies on the first counted crossing, which costs one crossing, but
it seldom qualifies at one offset on two crossings in a row.

While a link is locked, the header at the lock offset is checked. If it
qualifies the loss count is cleared. If it fails the loss count goes up by one,
and when it reaches LOSS_N the lock is dropped in this crossing. The lock is
also dropped in the crossing in which the run counter of an offset other than
the lock offset reaches 7. That offset has then followed like a header on
seven crossings in a row beside the lock offset, and the link can no longer
tell which of the two is the header. A dropped lock clears the loss count and
every run counter, so a new search starts from the next crossing. When both
offsets go on following, that search has no quiet crossing and the link stays
unlocked and flagged for as long as they do.

For example, a link can lock on a copy of its header that follows while the
front end's headers are still missing, because nothing tells the copy from a
header then. If the header qualifies from crossing c1 on, the link still
delivers the copy's cells up to c1 + 5 and drops the lock on c1 + 6. One or
two crossings in a row at some offset are common in random payload, so a
lower limit would drop good locks.

The lock bound is counted from the first valid word. Let the word captured
for crossing c0 and every later word be valid, and let the link carry headers
with consecutive tags at offset k from the word of c0 on. The search counts
from c0 + 2, and k's run counter is c - c0 - 1 on crossing c (up to 7), so no
other offset leads and the link locks to no other offset. Crossing c0 + 2 is
quiet when no other offset qualifies on it, and a later crossing c when no
other offset qualifies on both c - 1 and c. The link locks to k on the first
crossing c from c0 + max(LOCK_N, 3) + 1 on such that c - 2, c - 1 and c are
quiet. Without another offset that qualifies on c0 + 2 or on two crossings in
a row, the link is locked within max(LOCK_N, 3) + 2 crossings counted from c0
itself. A crossing reset off the counter wrap breaks the tag sequence, so it
costs a locked link one loss count and restarts every run.

An input link reset fast command unlocks every link and clears every run
counter and quiet count before the qualification of the crossing that carries
it, so that crossing already counts as the first of a new search when its
three words are valid.

Cells and the link error flag
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A link delivers its four codes only when it is enabled in LINK_ENABLE, locked
after this crossing's lock decision, and its header at the lock offset
qualifies on this crossing, and, for a link that selects the pattern
generator, its aligned word takes no bit of a flagged word (see Failures and
flags). In every other case the link gives four zero codes.
An enabled link that does not deliver sets the frame's link error flag. This
includes a locked link whose header fails, so a link that goes dead is flagged
from its first bad crossing, not only once LOSS_N failures have dropped it.
A link disabled in LINK_ENABLE is searched and locked as usual (LINK_LOCKED
shows it) but always gives zero codes and never sets the flag. The eleven
other links are unaffected by the state of one link.

The time base also checks the tag of each delivering link against the local
crossing number n: the expected tag is ((n - TAG_OFFSET) mod 3564) mod 8. A
mismatch sets the frame's link error flag and is counted once per crossing in
TAG_MISMATCH_COUNT. The cells are still delivered and the lock is kept.

A crossing without a strobe at its phase 0 (see below) is processed with all
twelve input words taken as zero. These words are not valid, so no offset
qualifies on that crossing, no link delivers and every locked link counts one
failure. The invalid word stays in the window of the next two crossings (see
Qualifying offsets). A link locked at offset 0 therefore fails on the missing
crossing and the next one, and a link locked at offsets 1 to 31 fails on the
missing crossing and the next two, whatever the words. One missing strobe
costs a link locked at offsets 1 to 31 three failures, so LOSS_N should be 4
or more where strobes may be lost.

Time base
---------

The slot phase counter runs from 0 to 12. It is unlocked after reset and runs
freely, reading 0 in the first cycle after reset, until the first strobe
after reset locks it: the strobe cycle becomes phase 0 and the counter
runs on. A token is started at every later phase 0, so the first crossing
processed after reset is the one of the second strobe. Each token starts one
crossing: its link words and fast command are sampled in that cycle if
s_link_strobe is high.

A slot with a strobe error is flagged in the frame's strobe error flag and
counted in STROBE_ERR_COUNT, once for each error. The errors are:

* no strobe at phase 0: counted once, and the crossing is processed with zero
  words and an idle fast command;
* a strobe at any phase other than 0: counted once per such strobe, and the
  crossing whose slot it falls in is flagged. Its data and fast command are
  not used.

The slot that starts at a locking or relocking strobe owns no token. A strobe
at another phase of that slot is counted but flags no crossing.

Relock
~~~~~~

The counter keeps its rhythm through strobe errors, so frames keep leaving one
per token. It relocks only when, in four consecutive slots, no strobe came at
phase 0 and exactly one strobe came, at the same phase q in each. The fourth
such strobe becomes phase 0 and is counted in STROBE_ERR_COUNT like the three
before it. It starts no token; the next token starts 13 cycles later, at the
new phase 0. A doubled strobe (one at phase 0 and one elsewhere in every slot)
therefore never relocks.

Every token in flight at a relock is flagged with the strobe error, except the
tokens at cycles 58 to 64, whose flags the packer has already taken (their data
was captured before the strobe moved). Nothing is restarted and no token is
added or removed, so the latency of every later crossing is L as before. When q is 1 to 6 the strobe came late, and the next
token takes the next crossing number. When q is 7 to 12 the strobe came early,
one input crossing was passed over, and the next token's crossing number is
two more than the last one.

Crossing and orbit counters
~~~~~~~~~~~~~~~~~~~~~~~~~~~

Each token takes a crossing number from 0 to 3563: one more than the previous
token's, modulo 3564 (two more after an early relock). The first token after
reset is crossing 0. Each time a token's crossing number is 0, the orbit counter
goes up by one (modulo 256), except for the first token after reset, which
leaves it at 0.

Fast commands
~~~~~~~~~~~~~

The fast-command word sampled with a token's strobe is decoded as follows. The
codes are at Hamming distance 4 or more from each other, so a single bit error
is never read as another command.

=================== ====== ====================================================
Command             Code   Effect, on the crossing that carries it
=================== ====== ====================================================
idle                0x00   none
crossing reset      0x0F   this crossing is number 0; off the wrap it is counted
orbit reset         0xF0   the orbit counter is 0 in this crossing
input link reset    0x33   every link restarts its search with this crossing
output link reset   0xCC   this frame and the next TRAIN_COUNT - 1 are training
=================== ====== ====================================================

Any other word is invalid: it is counted in FCMD_INVALID_COUNT and ignored. A
crossing reset is off the wrap when the previous token's crossing number was not
3563, and is then counted in OFF_WRAP_COUNT. A crossing reset on the first token
after reset is not counted. The crossing reset does not change
the orbit counter except through the rule above (a crossing numbered 0 counts
one orbit). An orbit reset sets the orbit counter to 0 for this crossing.

Number formats and datapath steps
---------------------------------

All steps below are exact integer steps. The reference model reproduces them
bit for bit.

Cell map
~~~~~~~~

Link j carries cells 4j to 4j+3. Cell i sits in plane i / 16, row
(i mod 16) / 4 and column i mod 4 of the encoder's three 4x4 planes.

Calibration
~~~~~~~~~~~

Each cell i has an 11-bit gain G_i with 10 fraction bits. Its calibrated
energy is E_i = floor(value_i x G_i / 1024), at most 491,280 (19 bits), where
value_i is the value of its charge code. The module sum is S = sum of E_i, at
most 23,581,440 (25 bits).

Normalizer
~~~~~~~~~~

If S = 0, every fraction F_i is 0 and the frame's zero-sum flag is set. The
latents of that crossing are then 0, since every sum below is 0.

Otherwise let p be the position of the leading one of S (2^p <= S < 2^(p+1)).
The reciprocal is R = floor(2^(p+12) / S), a 13-bit value from 2048 to 4096.
Each energy is cut to its top bits relative to p, with s = max(p - 11, 0) and
C_i = floor(E_i / 2^s), below 2^12. The fraction is

    F_i = min(255, floor((C_i x R + 2^(t-1)) / 2^t)),  t = p - s + 4

which approximates E_i x 256 / S rounded to nearest, saturated at 255.

For example, with four cells of energy 1000 and the rest zero, S = 4000,
p = 11, R = floor(2^23 / 4000) = 2097, s = 0, t = 15, and each of the four
fractions is floor((1000 x 2097 + 16384) / 32768) = 64.

Convolution
~~~~~~~~~~~

The encoder has two topologies on the same weight bits. Topology A (mode 0)
has 8 filters with ternary weights, topology B (mode 5) has 4 filters with
4-bit signed weights. Both read the fractions the same way.

The input x[c][r][q] is the fraction of the cell in plane c, row r, column q.
Each filter f (0 to 7 in A, 0 to 3 in B) has 27 weights W[f][c][kr][kq]. For
the output position (orow, ocol), both 0 or 1 (stride 2, padding 1):

    A[f][orow][ocol] = clamp(sum over c, kr, kq of W[f][c][kr][kq] x x[c][2 orow - 1 + kr][2 ocol - 1 + kq])

where a term whose row or column falls outside 0 to 3 is zero, and clamp(v)
limits v to the signed ACC_W range, -2^(ACC_W-1) to 2^(ACC_W-1) - 1. The sum
is formed exactly and then clamped, never wrapped. Then

    act = min(255, floor((max(A, 0) + h) / 2^sh)),  h = 2^(sh-1) if sh > 0, else 0

with sh = CONV_SHIFT[f] (0 to 15), that is ReLU, a right shift with round half
up, and saturation. The activation index is a = 4f + 2 orow + ocol, so A
gives 32 activations and B gives 16 (a from 0 to 15).

In A a sum is at most 27 x 255 = 6,885 in magnitude, so the clamp never acts
at any ACC_W. In B it is at most 27 x 255 x 8 = 55,080, and at the default
ACC_W of 16 an all -8 filter on fractions of 255 clamps to -32,768. Fractions
of one crossing add up to at most about 280, so sums of real showers stay
below about 2,300 in magnitude.

Dense and quantizer
~~~~~~~~~~~~~~~~~~~

Each latent j (0 to 15) has one weight D[j][a] per activation, 32 ternary
weights in A and 16 4-bit weights in B:

    B_j = clamp(sum over a of D[j][a] x act[a])
    Q_j = max(B_j, 0) x SCALE[j]
    latent_j = min(2^LW - 1, floor((Q_j + h) / 2^sh)),  h = 2^(sh-1) if sh > 0, else 0

with clamp as above, SCALE[j] from 0 to 15, sh = DENSE_SHIFT[j] from 0 to 15
and LW = LATENT_WIDTH from 3 to 9. In A the sum is at most 32 x 255 = 8,160
in magnitude and the clamp never acts. In B it is at most 16 x 255 x 8 =
32,640, so below ACC_W 16 real showers can reach the clamp (16 activations of
255 with weight +7 give 28,560), and B's latents then depend on ACC_W.

Weights
~~~~~~~

A ternary weight of A is two bits: 00 is 0, 01 is +1, 11 is -1 and 10 is 0.
A weight of B is four bits two's complement, -8 to +7, and every code is
legal. The register map gives their places in CONV_WEIGHT and DENSE_WEIGHT.

Energy codes
~~~~~~~~~~~~

Energies in payloads are sent as 7-bit codes of the charge-code format. For an
energy E below 8 the code is E. Otherwise, with b the position of the leading
one of E, e = b - 2 and m = floor(E / 2^(b-3)) - 8, the code is {e, m}; when e
exceeds 15 the code saturates to 0x7F. The module sum and the super-trigger-cell
sums use the same rule with a 5-bit exponent (8-bit code), which never
saturates.

Frame
-----

A frame is MAX_LINKS x 32 bits. Frame bit b is bit b mod 32 of the word of
output link b / 32. A field of width w that starts at bit s occupies frame bits
s to s + w - 1, with its least significant bit at s.

================ ====== =====================================================
Field kind       Width  Content
================ ====== =====================================================
header           8      HEADER register
crossing tag     12     crossing number of the frame's crossing
mode             3      mode code of the frame's payload (see Payloads)
error flags      4      bit 0 link error, 1 zero sum, 2 truncation, 3 strobe
module sum       8      module sum S as an 8-bit energy code
record pointer   9      see the threshold-sum mode
payload          P      the mode's payload, zero above its width
frame CRC        16     CRC of the frame's enabled links (see Frame CRC)
upset report     4      regions with a corrected upset (see Upset report)
================ ====== =====================================================

Each field kind has a start bit and an enable in the packing table, and P is
the payload capacity. The payload field always spans P bits. The mode's payload
of width W sits in its low W bits and the other P - W bits are zero.

Every bit of an enabled link (link k below OUT_LINKS) that no enabled field
covers carries bit b mod 32 of IDLE_WORD, and every word of a link from
OUT_LINKS up carries IDLE_WORD.

Training frames carry TRAIN_WORD on every link below OUT_LINKS and IDLE_WORD
on the others. An output link reset fast command makes the frame of its own
crossing and of the next TRAIN_COUNT - 1 crossings training frames (none when
TRAIN_COUNT is 0). A second output link reset restarts the count. The number of training frames
is the TRAIN_COUNT in effect for the crossing that carries the reset, even if a
commit changes it during training. Frames still leave one per crossing, with
m_link_strobe.

Outside the threshold-sum mode the truncation flag is set only in the first
data frame after records were discarded (see Discarding the queue), and in
a record frame of the automatic modes that carries a cut record (see
Automatic mode choice).

The error flags field is required only in the automatic modes. In modes 0 to 5
a table without it is valid and its frames carry no link error, zero-sum,
truncation or strobe error flag at all. That is the software's choice.

Payloads
~~~~~~~~

================= ============= ===============================================
Mode (MODE)       Width W       Content
================= ============= ===============================================
encoder (0)       16 x LW       latent j at bits j LW to j LW + LW - 1
threshold-sum (1) P             next P bits of the record stream
best-choice (2)   13 x N        pair r at 13r: address (6 bits), then code (7)
super cell (3)    120           sum k at 10k: 8-bit code, then position (2)
repeater (4)      336           input code of cell i at 7i
encoder B (5)     16 x LW       latent j at bits j LW to j LW + LW - 1
automatic (6)     16 x LW or    latents of topology A, or the crossing's own
                  a record      record (see Automatic mode choice)
automatic B (7)   16 x LW or    latents of topology B, or the crossing's own
                  a record      record
================= ============= ===============================================

The mode field of a frame carries MODE, except in the automatic modes, where it
names the payload that the frame carries:

============ ================================ ==========
MODE         Payload of the frame             Mode field
============ ================================ ==========
0 to 5       the mode's payload               MODE
6            latents of topology A            0
6            the crossing's own record        6
7            latents of topology B            5
7            the crossing's own record        6
============ ================================ ==========

A back end can therefore decode every frame by its mode field alone, and code 7
never appears in a frame. All latent payloads have the same layout, so the
mode field is what tells the back end which network made the latents, and the
table check requires it in every mode that sends latents (0, 5, 6 and 7).

Best-choice sends the N cells (N = BC_N, 1 to 16) of highest energy in
descending order, ties to the lower address, with each energy as its 7-bit code.
In every pair and super-trigger-cell field the first item named sits in the low
bits, so pair r has the address in bits 13r to 13r + 5 and the code in bits
13r + 6 to 13r + 12.

The super-trigger-cell sums group k (0 to 11) in plane k / 4 covers rows
2 ((k mod 4) / 2) and the one after, and columns 2 (k mod 2) and the one after.
The position is 2 dr + dc of its cell of largest calibrated energy E_i within
the group, ties to the lower position.

The repeater sends the 48 input codes as delivered by the aligner (zero for a
link that does not deliver).

In every mode but threshold-sum an enabled record pointer field carries 0x1FF,
except in a record frame of the automatic modes, where it carries 0.

Threshold-sum records
~~~~~~~~~~~~~~~~~~~~~

Cell i is selected when E_i >= THRESHOLD[i]. One record per crossing is written
to the payload buffer, as a bit stream, least significant bit first:

========= ====== ============================================================
Bits      Width  Content
========= ====== ============================================================
0 to 11   12     crossing number of the record's crossing
12 to 17  6      cell count
18        1      truncation flag of this record
19        1      link error flag of this record's crossing
20        1      strobe error flag of this record's crossing
21 to 68  48     address map, bit 21 + i for cell i
69 on     7 each energy codes of the cells in the map, ascending address
========= ====== ============================================================

An empty record is 69 bits, and the longest, with all 48 cells, is 405 bits.
The energy codes are the 7-bit codes of the Energy codes section.

The stream and its frames
^^^^^^^^^^^^^^^^^^^^^^^^^

The buffer holds the stream as a queue of bits. Let O be the number of bits
waiting when the frame of crossing n is formed. That frame takes the first
min(O, P) of them, in stream order, into its payload field from bit 0 up, and
the rest of the field is zero. Only then is the record of crossing n appended,
so a record is first seen in the frame of the next crossing at the earliest.
For example, with P = 80 and an empty buffer, a record of 83 bits from
crossing n fills the payload of frame n + 1 with its first 80 bits, and frame
n + 2 carries its last 3 bits in payload bits 0 to 2, followed by the start of
record n + 1 at bit 3 (record pointer 3).

The record pointer of a frame gives the payload bit at which the first record
that starts among the bits this frame takes starts, or 0x1FF when none does.

The buffer accepts at most BUF_DEPTH x P bits. With O' = O - min(O, P) bits
left after frame n has taken its share, the free space for record n is
BUF_DEPTH x P - O'. A record longer than that is cut after the largest number
of its cells, in ascending address order, that fits; its map and count are cut
to match and its own truncation flag (record bit 18) is set. The truncation
flag of frame n is then set too. The table check keeps P at 69 or more, so
BUF_DEPTH x P - O' is always at least P and a record with no cells always
fits. No crossing is dropped.

The buffer is empty after reset and receives records only for crossings whose
pack-group MODE is threshold-sum. A frame in another mode takes nothing from
the buffer. In particular the automatic modes (6 and 7) queue nothing: their
record frames carry the record of their own crossing (see Automatic mode
choice).

Discarding the queue
^^^^^^^^^^^^^^^^^^^^

Three events empty the queue before the frame of the crossing they fall on
takes its bits:

* A commit whose target is crossing T leaves the threshold-sum mode. Frame T
  is formed in the new mode and the buffer stays empty.
* A commit whose target is crossing T keeps the threshold-sum mode and changes
  PAYLOAD_CAP or any start or enable of the field table, the entries of the
  frame CRC and the upset report included. Frame T takes no payload bits, and record T is the first
  record appended under the new table.
* An output link reset on crossing R. Frames R to R + TRAIN_COUNT - 1 are
  training frames and the first data frame is D = R + TRAIN_COUNT, so D = R
  when TRAIN_COUNT is 0.

A training frame takes no bits from the buffer, and the record of its crossing
is discarded instead of appended. The buffer is therefore empty when frame D
is formed. In the threshold-sum mode frame D takes no payload bits and has
record pointer 0x1FF, and record D is appended after it as usual. A commit that
enters the threshold-sum mode at crossing T also finds the buffer empty, so
frame T takes no payload bits either.

The truncation flag tells the back end that records were lost. Below, the mode
of a crossing is its pack-group MODE, which is the new one on a commit's
target. For each crossing in turn:

1. An event above that finds at least one record queued makes a flag owed. So
   does a training frame whose crossing is in the threshold-sum mode, because
   its record is discarded.
2. A data frame has the truncation flag set when a flag is owed, in every
   mode, and no flag is owed after it. Its flag is also set when its own record
   is cut.

An event that finds the queue empty, and a training frame in another mode,
discard nothing and owe no flag. The automatic modes count as other modes
here: a commit from threshold-sum to mode 6 or 7 leaves the threshold-sum mode,
a commit from 6 or 7 to threshold-sum enters it with the buffer empty, and a
training frame in mode 6 or 7 discards nothing and owes no flag. Owed flags do not add up, so any number of
discards before one data frame flag that frame alone. A reset clears an owed
flag. In every other case the truncation flag is 0.

Commits during training
^^^^^^^^^^^^^^^^^^^^^^^

A commit on a training frame, or on frame D, takes effect on its target as on
any other crossing, and the rules above give the outcomes in the table. The
table assumes an output link reset on R with TRAIN_COUNT 1 or more and a commit
whose target T lies from R to D. Before a commit that leaves the mode or changes
its table, the mode was threshold-sum and records are queued before R. Before
one that enters it, the queue is empty. Frame D has record pointer 0x1FF in
every row, and the frame after it has the truncation flag clear unless its own
record is cut.

================== ====================================== =====================================================
Commit on T        Records discarded                      Frame D
================== ====================================== =====================================================
enters, T < D      records T to D - 1                     threshold-sum, no payload bits, flag set
enters, T = D      none                                   threshold-sum, no payload bits, flag clear
leaves, T < D      queue before R, records R to T - 1     new mode, flag set, buffer stays empty
leaves, T = D      queue before R, records R to D - 1     new mode, flag set, buffer stays empty
changes, T < D     queue before R, records R to D - 1     threshold-sum, no payload bits, flag set, new table
changes, T = D     queue before R, records R to D - 1     threshold-sum, no payload bits, flag set, new table
any, T = R         as in the T < D row                    as in the T < D row, with D = R + the new TRAIN_COUNT
================== ====================================== =====================================================

A commit that leaves the mode on R itself discards only the queue before R,
since no training crossing is then in the threshold-sum mode. With TRAIN_COUNT
0, R is frame D and the T = D rows apply: a commit that enters the mode on R
finds nothing to discard and frame R has the flag clear, while one that leaves
it or changes its table discards the queue before R and flags frame R.

For example, take P = 80, TRAIN_COUNT 3 and an output link reset on crossing
100 in the threshold-sum mode, with a commit on crossing 101 that sets P to
120. The records queued before frame 100 and records 100 to 102 are discarded,
and frames 100 to 102 are training frames. Frame 103 takes no payload bits,
has record pointer 0x1FF and the truncation flag set, and record 103 is the
first appended at P = 120. Frame 104 takes the first min(L103, 120) bits, where
L103 is the length of record 103, with record pointer 0, and its truncation
flag is clear unless record 104 is cut.

Automatic mode choice
~~~~~~~~~~~~~~~~~~~~~

At high pile-up a threshold-sum record grows past what the links carry, while
at low occupancy a short record sends exact energies that the latents would
blur. Modes 6 and 7 choose between the two for every crossing on its own. The
occupancy of a crossing is its number of selected cells (E_i >= THRESHOLD[i],
as for its threshold-sum record). A crossing whose occupancy is at most
AUTO_MAX_CELLS is sent as its own record, and any other as the latents of the
encoder, topology A in mode 6 and topology B in mode 7. With AUTO_MAX_CELLS 0
only crossings with no selected cell are sent as records.

Every crossing still gives exactly one frame, L cycles after its strobe, in the
layout of the table. A record frame carries:

* mode field 6, in both modes;
* in the payload field, the whole record of the frame's own crossing in the
  format of Threshold-sum records, from payload bit 0, and zeros from bit
  69 + 7 x occupancy up;
* record pointer 0, when that field is enabled;
* the error flags as in every mode.

A latents frame carries mode field 0 in mode 6 and 5 in mode 7, the latents as
in modes 0 and 5, and record pointer 0x1FF. The record is that of the frame's
own crossing, so its link error and strobe error bits equal the frame's own
flags, and its truncation bit is 0 unless the record is cut after an upset (see
Radiation hardening). The table check keeps P at least as long as the longest
record that can be chosen, so a record is never cut for room and nothing is
queued. The truncation flag of a frame in these modes is set only by the
owed-flag rule of Discarding the queue or by such an upset.

A crossing with a module sum of zero has every energy at zero, so it selects
only cells whose threshold is 0. With every threshold above zero it is sent as
an empty record of 69 bits whatever AUTO_MAX_CELLS is, and the frame has the
zero-sum flag set.

For example, take the reset table (payload at bit 35, P = 80, mode field at
bit 20, record pointer disabled) with LATENT_WIDTH 5, MODE 6 and
AUTO_MAX_CELLS 1. If crossing 100 selects only cell 9, with energy 1000 (code
0x3F), its frame has mode field 6 and a record of 76 bits in payload bits 0 to
75: crossing number 100 in bits 0 to 11, count 1 in bits 12 to 17, bits 18 to
20 clear, bit 30 of the map set, 0x3F in bits 69 to 75 and zeros in bits 76 to
79. If crossing 101 selects cells 9 and 10, its occupancy of 2 is above the
limit, so its frame has mode field 0 and the 16 latents of topology A in all
80 payload bits.

Frame CRC
~~~~~~~~~

A data frame can carry a CRC of its enabled links, so that the back end can
tell a frame that was spoiled after it was assembled: in the output register,
in the serializer or on the link. The frame CRC field (kind 7) is 16 bits wide
and has its own start and enable like every other field. The table check
requires its start to be a multiple of 16, so it always fills the low or the
high half of one link word. It is disabled at reset and no mode requires it.

The CRC is CRC-16 with the polynomial x^16 + x^12 + x^5 + 1 (0x1021), the
initial value 0xFFFF, no reflection and no final XOR. Its message is frame
bits 32 x OUT_LINKS - 1 down to 0, in that order, so the word of link
OUT_LINKS - 1 comes first and each word is taken from bit 31 down to bit 0.
The 16 bits of the CRC field itself are taken as 0. The message covers every
bit of the enabled links, idle fill included, and no bit of the links from
OUT_LINKS up. Bit j of the remainder (the coefficient of x^j) is placed at
frame bit s + j, where s is the field's start. Read as bytes, most significant
byte of link OUT_LINKS - 1 first, the message gives the same value as Python's
binascii.crc_hqx(message, 0xFFFF).

In this order frame bit b adds x^(b + 16) mod G to the remainder whatever
OUT_LINKS is, and the initial value adds 0xFFFF x^(32 OUT_LINKS) mod G, which
is 0x84C0 for one link and 0x4685 for 13. A link above OUT_LINKS acts as
leading zeros.

Training frames are not changed: every link below OUT_LINKS carries
TRAIN_WORD, including the bits of an enabled CRC field, and no CRC is
computed. A data frame whose CRC field is disabled carries no CRC, and its
bits there are idle fill as usual.

For example, take OUT_LINKS 2, MODE 2 with BC_N 1, IDLE_WORD 0 and the table
header at 0, crossing tag at 8, mode at 20, error flags at 23, module sum at
27, payload at 35 with P = 13 and the frame CRC at 48, with the record pointer
disabled. Crossing 100 has no flag raised, module sum code 0x3F, and its
highest cell is cell 9 with code 0x3F. Before the CRC, link 0 holds
0xF82064A5 and link 1 holds 0x00007E49, so the message is the bytes
00 00 7E 49 F8 20 64 A5 and the CRC is 0xF3FC. The frame leaves with link 0 =
0xF82064A5 and link 1 = 0xF3FC7E49.

The block also checks its own output. For every data frame with the CRC field
enabled it computes the CRC again from the output register as it holds the
frame in cycle S + 2, where S is the cycle of the frame's m_link_strobe, and
compares it with the field's bits there. A mismatch can only come from a flip in the
output register or in the CRC stage, and it is counted in CRC_MISMATCH (see
Frame counters). Training frames and frames with the field disabled are not
checked.

Upset report
~~~~~~~~~~~~

The upset counters tell how many upsets were corrected but not when. The
upset report field (kind 8) tells the back end, frame by frame, in which
regions of the hardened state a copy disagreed with the others since the
previous data frame. It is 4 bits wide, has its own start and enable at
0x0134 (REPORT_FIELD) and is disabled at reset. Bit r is set when a cell of
region r reported a mismatch in the frame's window:

====== ================== ===================================================
Bit    Region             Cells
====== ================== ===================================================
0      configuration      every configuration bit, shadow and active copies,
                          and the snapshot settings registers
1      time base          slot phase and strobe state, token line, crossing
                          and orbit counters, the time base's link error,
                          strobe error, relock, commit and training pipelines,
                          and the reset synchronizer's chains and settle flops
2      link aligner       lock state, run counters and offsets of every link,
                          and the pattern generator's state kept across
                          crossings
3      control            payload buffer, packer, snapshot buffer (run state,
                          the settings it took at the arm, ring pointer, post
                          count and status) and the
                          configuration unit's own state: I2C target,
                          register access, commit machine, table check,
                          event and frame counters and their latched high
                          bytes, and the registers that carry upsets to the
                          counters and to this report
====== ================== ===================================================

Together the four regions hold every hardened cell of the block. A cell
reports a mismatch in a cycle when its three copies do not all agree in that
cycle. A flip of one copy that one clock edge sees, the one that ends cycle
t, is a mismatch in cycle t, and the cell corrects it at that edge. The reset
synchronizer has two exceptions. A flip of the first flop of a chain shows as
a mismatch of the chain in cycle t + 1 only, and a flip of a first settle flop
shows in cycles t and t + 1, because the second settle flop takes it on.

A mismatch reaches the report three cycles later, through the same kind of
registered OR stages that carry it to the upset counters. Each data frame
takes its report with its other field values at position 60, in cycle S - 4,
where S is the cycle of the frame's m_link_strobe. A data frame that leaves in
cycle S therefore reports the mismatches of cycles S' - 6 to S - 7, where S'
is the strobe cycle of the previous data frame, and the first data frame
after reset reports those from the first cycle after reset on. Every cycle
belongs to exactly one data frame, so each mismatch cycle is reported once,
and a mismatch that lasts over a window's end shows in two consecutive data
frames. For example, with data frames at cycles 1000 and 1013, a mismatch in
cycle 993 is reported in the frame at 1000, and mismatches in cycles 994 to
1006 in the frame at 1013.

Training frames carry TRAIN_WORD as usual, and their window is added to the
next data frame's, so a report is never lost across training. A data frame
whose report field is disabled still takes its window and carries nothing.
The field's enable changes only whether the report bits are placed in the
frame. The windows, the upset counters and every other field are the same
with the field on or off. The frame CRC, where enabled, covers the frame as
sent, so it differs by the report bits alone. A commit that changes the
field's entry in the threshold-sum mode discards the queue like any other
table change (see Discarding the queue). The report bits are
placed before the frame CRC is computed, which covers them like any other
bit. A reset clears the report, and mismatches that no data frame has taken
by then are not reported.

The three chains of the reset synchronizer can disagree for a cycle at a
clean release of rst_n, when one of them samples the rising edge one clock
later than the others. Their mismatch is therefore ignored during reset and
in the first two cycles after reset, both in the report and in
UPSET_CONTROL_COUNT. Take r as the first cycle after reset, the cycle that
follows the clock edge of the voted release. A flip of a chain flop whose
mismatch cycle falls in reset, in r or in r + 1 is neither reported nor
counted, and one whose mismatch cycle is r + 2 or later is both. The
mismatch cycle decides, not the cycle of the flip, so a first chain flop
flipped in r + 1 shows in r + 2 and is reported and counted. The settle flops
that time this window are voted too, and a flip of one of them is reported
and counted at any time, in r and r + 1 as well. Mismatches of every other
region are reported and counted from r on.

As an example, take the frame of the Frame CRC example with OUT_LINKS 3 and
the upset report enabled at 64. With no upset in its window the frame leaves
with link 0 = 0xF82064A5, link 1 = 0x463B7E49 and link 2 = 0x00000000. If one
copy of an aligner run counter was flipped in a cycle of its window, link 2 =
0x00000004 and link 1 = 0xDAD47E49, because the CRC covers the report bit.

Packing table check
~~~~~~~~~~~~~~~~~~~

A table and mode setting is valid when all of these hold:

* MODE is a mode that the release provides;
* LATENT_WIDTH is 3 to 9, BC_N 1 to 16, OUT_LINKS 1 to MAX_LINKS,
  LOCK_N 1 to 7 and LOSS_N 2 to 7;
* no two enabled fields share a bit;
* every enabled field ends inside the enabled links (s + w <= 32 OUT_LINKS);
* the payload field is enabled and the mode's payload width W is at most P
  (W is 16 x LW in modes 0, 5, 6 and 7);
  in threshold-sum mode the record pointer is enabled and P is at least 69;
  in every mode that sends latents (0, 5, 6 and 7) the mode field is enabled;
* in the automatic modes (6 and 7) the error flags field is enabled,
  AUTO_MAX_CELLS is at most 48, and 69 + 7 x AUTO_MAX_CELLS is at most P;
* an enabled frame CRC field starts on a multiple of 16.

The record pointer is not required in modes 6 and 7. AUTO_MAX_CELLS 48 fits
only at 13 or 14 links (405 + 3 + 4 = 412 of 416 bits at 13). At MAX_LINKS 4
the largest valid AUTO_MAX_CELLS is 7. In modes 0 to 5 AUTO_MAX_CELLS is not
checked. The frame CRC field takes part in the overlap and link rules like
every other enabled field, so with the CRC enabled AUTO_MAX_CELLS can reach 46
at 13 links and 5 at 4 links. The upset report field follows the same two rules
and may start on any bit.

CHECK_STATUS shows the live result for the shadow copy.

Registers
---------

The I2C target answers at the 7-bit address {1100, i2c_addr}. Registers are
8 bits wide at 16-bit addresses. A multi-byte field sits least significant
byte first. Unused bits read 0 and ignore writes, and write-only registers
read 0. Reads of an unmapped address give 0, and writes to it or to a
read-only register are acknowledged and have no effect.

Status and control
~~~~~~~~~~~~~~~~~~

======= ========================= ==== ===== ==================================
Address Name                      Type Reset Content
======= ========================= ==== ===== ==================================
0x0000  ID                        RO   0x4D  block identifier
0x0001  REVISION                  RO   0x06  register map revision
0x0002  MAX_LINKS                 RO   par.  build parameter
0x0003  BUF_DEPTH                 RO   par.  build parameter
0x0004  ACC_W                     RO   par.  build parameter
0x0010  COMMIT_CTRL               WO   0     bit 0 arm, bit 1 cancel
0x0011  COMMIT_TARGET_LO          RW   0x00  target crossing bits 7:0
0x0012  COMMIT_TARGET_HI          RW   0x00  target crossing bits 11:8 in 3:0
0x0013  COMMIT_STATUS             RO   0x00  see below
0x0014  CHECK_STATUS              RO   live  see below
0x0018  COUNTER_CLEAR             WO   0     one bit per counter, see below
0x0019  STROBE_ERR_COUNT          RO   0     strobe errors
0x001A  FCMD_INVALID_COUNT        RO   0     invalid fast-command words
0x001B  OFF_WRAP_COUNT            RO   0     crossing resets off the wrap
0x001C  TAG_MISMATCH_COUNT        RO   0     crossings with a tag mismatch
0x001D  UPSET_CONFIG_COUNT        RO   0     corrected configuration upsets
0x001E  UPSET_CONTROL_COUNT       RO   0     corrected control-state upsets
0x001F  GEN_ERROR_COUNT           RO   0     crossings with a flagged generated
                                             word (see Pattern generator)
0x0020  LINK_LOCKED_LO            RO   0     lock flags of links 7:0
0x0021  LINK_LOCKED_HI            RO   0     lock flags of links 11:8 in 3:0
0x0022  ORBIT_COUNT               RO   0     orbit counter
0x0023  TIME_STATUS               RO   0     bit 0: slot phase locked
0x0024  PATTERN_STATUS            RO   0     bit 0 generator owns the pattern
                                             memory, bit 1 a window access
                                             was refused (sticky)
0x0027  FRAME_COUNTER_CLEAR       WO   0     one bit per frame counter
0x0028  LINK_ERR_FRAMES_LO        RO   0     frames with the link error flag
0x0029  LINK_ERR_FRAMES_HI        RO   0     high byte, see Frame counters
0x002A  ZERO_SUM_FRAMES_LO        RO   0     frames with the zero-sum flag
0x002B  ZERO_SUM_FRAMES_HI        RO   0     high byte
0x002C  TRUNC_FRAMES_LO           RO   0     frames with the truncation flag
0x002D  TRUNC_FRAMES_HI           RO   0     high byte
0x002E  STROBE_ERR_FRAMES_LO      RO   0     frames with the strobe error flag
0x002F  STROBE_ERR_FRAMES_HI      RO   0     high byte
0x0030  CRC_MISMATCH_LO           RO   0     frames failing the self-check
0x0031  CRC_MISMATCH_HI           RO   0     high byte
0x0040  SNAPSHOT_CTRL             WO   0     bit 0 arm, 1 trigger, 2 stop
0x0041  SNAPSHOT_STATUS           RO   0     see Snapshot buffer
0x0042  SNAPSHOT_TRIGGER_ENTRY    RO   0     trigger entry in 3:0
0x0043  SNAPSHOT_VALID            RO   0     entries written, 4:0
0x0044  SNAPSHOT_NEXT             RO   0     ring pointer in 3:0
0x0045  SNAPSHOT_TRIG_CROSSING_LO RO   0     trigger crossing bits 7:0
0x0046  SNAPSHOT_TRIG_CROSSING_HI RO   0     trigger crossing bits 11:8 in 3:0
0x0048  SNAPSHOT_SOURCE           RW   0     bit 0: 0 input words, 1 frames
0x0049  SNAPSHOT_TRIGGER          RW   0     trigger kinds in 6:0
0x004A  SNAPSHOT_POST             RW   0     entries after the trigger, 3:0
0x004B  SNAPSHOT_CROSSING_LO      RW   0     crossing trigger bits 7:0
0x004C  SNAPSHOT_CROSSING_HI      RW   0     crossing trigger bits 11:8 in 3:0
0x0800  pattern window            RW   --    see Pattern generator
0x1000  snapshot window           RO   --    see Snapshot buffer
======= ========================= ==== ===== ==================================

The event counters from 0x0019 to 0x001F are 8 bits and saturate at 255.
Each register below changes at the end of the cycle given, so a read that
takes its byte (see I2C target) in a later cycle includes the change.
GEN_ERROR_COUNT and the frame counters give their own cycles.

================== ==========================================================
Register           Changes at the end of
================== ==========================================================
STROBE_ERR_COUNT   the cycle of the strobe (cycle 0 of the token for a missing
                   strobe)
FCMD_INVALID_COUNT cycle 0 of the token
OFF_WRAP_COUNT     cycle 0 of the token
TAG_MISMATCH_COUNT cycle 4 of the token
ORBIT_COUNT        cycle 0 of the token
LINK_LOCKED        cycle 2 of the token
TIME_STATUS bit 0  the cycle of the locking strobe
================== ==========================================================

Writing 1 to a bit of COUNTER_CLEAR clears its counter: bit 0
STROBE_ERR_COUNT, 1 FCMD_INVALID_COUNT, 2 OFF_WRAP_COUNT, 3
TAG_MISMATCH_COUNT, 4 UPSET_CONFIG_COUNT, 5 UPSET_CONTROL_COUNT, 6
GEN_ERROR_COUNT. Bit 7 clears PATTERN_STATUS bit 1. An event counted in the
cycle in which the clear is applied is lost. The frame counters from 0x0028
up are described below.

COMMIT_STATUS bits: 0 armed, 1 done, 2 cancelled, 3 rejected (target), 4
rejected (check), 5 window open. Bits 1 to 4 are sticky and cleared by the next
arm. In the target token of a commit that passes its check, bit 5 is set in
cycles 0 to 57, bit 0 clears from cycle 1 and bit 1 is set from cycle 58, so a
read gives 0x21 in cycle 0, 0x20 in cycles 1 to 57 and 0x02 from cycle 58.
After a rejected check, bit 0 clears and bit 4 is set from cycle 1.

CHECK_STATUS bits, all 0 when the shadow is valid: 0 mode not provided, 1 a
setting out of range, 2 two fields overlap, 3 a field ends outside the enabled
links, 4 payload rule broken, 5 an enabled frame CRC field starts off a
multiple of 16. Bit 1 includes AUTO_MAX_CELLS above 48 in modes 6
and 7, and a PATTERN_LENGTH code above 4. Bit 4 includes a mode field left disabled in modes 0, 5, 6 and 7, and in
modes 6 and 7 an error flags field left disabled or a P below 69 + 7 x
AUTO_MAX_CELLS. Every code of MODE names a mode, so bit 0 is always 0. Each
bit is computed from the shadow values as they stand, out-of-range values
included.

Frame counters
~~~~~~~~~~~~~~

Five counters of 16 bits count frames as they leave. LINK_ERR_FRAMES,
ZERO_SUM_FRAMES, TRUNC_FRAMES and STROBE_ERR_FRAMES count the data frames sent
with the link error, zero-sum, truncation and strobe error flag, as those flags
are defined for the frame whether or not the table enables the error flags
field. CRC_MISMATCH counts the data frames that failed the output self-check
(see Frame CRC). Training frames are never counted. Each counter saturates at
65,535. A lost link flags every frame, so LINK_ERR_FRAMES saturates about
1.6 ms (65,535 crossings) after the loss.

A frame is counted in cycle S + 4, where S is the cycle of its m_link_strobe,
so a read that takes its byte in cycle S + 5 or later includes it. While the
slot phase stays locked, S + 4 is at slot phase 3.

Each counter has its low byte at the even address and its high byte at the
odd one. Reading the low byte returns bits 7:0 and, in the cycle in which the
byte is taken (see I2C target), latches bits 15:8 of the same value into the
counter's own high-byte register. Reading the high byte returns that latched
byte, never the live one, so a read of the low byte followed by the high
byte, such as one read of two bytes from the low address, gives one whole
16-bit value even while the counter counts. A read of the high byte alone
returns the high byte as it was at the last read of that counter's low byte,
and 0 if there was none since reset. A clear does not change the latched
byte.

Writing 1 to a bit of FRAME_COUNTER_CLEAR clears its counter: bit 0
LINK_ERR_FRAMES, 1 ZERO_SUM_FRAMES, 2 TRUNC_FRAMES, 3 STROBE_ERR_FRAMES, 4
CRC_MISMATCH. The write is applied like every register write (see Register
writes and the window), and a frame counted in the cycle in which the clear
is applied is lost. A clear that waited while writes were held is applied at
slot phase 3, in the cycle in which a frame is counted, so it takes that frame
with it. Frames counted between a read and the clear that follows it are lost
too, so software that must not lose a frame reads the counter again after the
clear instead of subtracting.

Configuration
~~~~~~~~~~~~~

Every configuration field exists as a shadow copy, which I2C reads and writes,
and one active copy per unit that reads it, which only a commit changes. The
group column names the active copies.

======= =================== ========= =================== ======================
Address Name                Bits      Reset               Group
======= =================== ========= =================== ======================
0x0100  MODE                2:0       0 (encoder)         pack, buffer, conv, dense
0x0101  LATENT_WIDTH        3:0       5                   dense, pack
0x0102  BC_N                4:0       16                  select, pack
0x0103  OUT_LINKS           3:0       4                   pack
0x0104  LINK_ENABLE_LO      7:0       0xFF                align
0x0105  LINK_ENABLE_HI      3:0       0xF                 align
0x0106  LOCK_N              2:0       3                   align
0x0107  LOSS_N              2:0       4                   align
0x0108  TAG_OFFSET          3:0       0                   tag, pattern
0x0109  TRAIN_COUNT         7:0       4                   pack
0x010A  HEADER              7:0       0xA5                pack
0x010C  IDLE_WORD           4 bytes   0x00000000          pack
0x0110  TRAIN_WORD          4 bytes   0xAAAAAAAA          pack
0x0120  FIELD table         7 x 2     see below           pack
0x012E  PAYLOAD_CAP         2 bytes   80                  pack, buffer
0x0130  AUTO_MAX_CELLS      5:0       0                   buffer
0x0132  CRC_FIELD           2 bytes   start 0, disabled   pack
0x0134  REPORT_FIELD        2 bytes   start 0, disabled   pack
0x0138  PATTERN_SOURCE_LO   7:0       0                   pattern
0x0139  PATTERN_SOURCE_HI   3:0       0                   pattern
0x013A  PATTERN_LENGTH      2:0       4 (16 entries)      pattern
0x013B  PATTERN_SLIP        4:0       0                   pattern
0x013C  PATTERN_HEADER      0         1                   pattern
0x0200  GAIN[i]             2 bytes   1024                calib
0x0300  THRESHOLD[i]        2 bytes   4095                select
0x0400  CONV_WEIGHT         54 bytes  0                   conv
0x0440  CONV_SHIFT[f]       3:0       0                   conv
0x0500  DENSE_WEIGHT        128 bytes 0                   dense
0x0580  DENSE_SCALE[j]      3:0       1                   dense
0x0590  DENSE_SHIFT[j]      3:0       0                   dense
======= =================== ========= =================== ======================

GAIN[i] is at 0x0200 + 2i (bits 7:0) and 0x0201 + 2i (bits 10:8 in 2:0).
THRESHOLD[i] is at 0x0300 + 2i and 0x0301 + 2i (bits 11:8 in 3:0).
PAYLOAD_CAP holds P in bits 7:0 of 0x012E and bit 8 in bit 0 of 0x012F.

The field table has two bytes per field kind k (0 header, 1 crossing tag,
2 mode, 3 error flags, 4 module sum, 5 record pointer, 6 payload) at
0x0120 + 2k: the low byte holds start bits 7:0, and the high byte holds start
bit 8 in bit 0 and the enable in bit 7. The entry of kind 7 (frame CRC) has the
same layout at 0x0132 (CRC_FIELD), because 0x012E holds PAYLOAD_CAP, and the
entry of kind 8 (upset report) at 0x0134 (REPORT_FIELD). The reset
table is:

=============== ===== =======
Field           Start Enabled
=============== ===== =======
header          0     yes
crossing tag    8     yes
mode            20    yes
error flags     23    yes
module sum      27    yes
record pointer  0     no
payload         35    yes
frame CRC       0     no
upset report    0     no
=============== ===== =======

With P = 80, OUT_LINKS = 4 and LATENT_WIDTH = 5 this table is valid for every
MAX_LINKS.

In topology A weights are packed four to a byte: weight w of a block sits in
byte w / 4 at bits 2 (w mod 4) + 1 and 2 (w mod 4). Convolution weight
W[f][c][kr][kq] has index w = ((3f + c) x 3 + kr) x 3 + kq with f from 0 to 7.
Dense weight D[j][a] has index w = 32j + a. CONV_SHIFT[f] is at 0x0440 + f,
DENSE_SCALE[j] at 0x0580 + j and DENSE_SHIFT[j] at 0x0590 + j.

Topology B reads the same 54 and 128 bytes as 4-bit weights, two to a byte:
weight w of a block sits in byte w / 2 at bits 4 (w mod 2) + 3 to 4 (w mod 2).
Convolution weight W[f][c][kr][kq] has index w = ((3f + c) x 3 + kr) x 3 + kq
with f from 0 to 3 (108 weights), and dense weight D[j][a] has index w = 16j +
a (256 weights). B uses CONV_SHIFT[0] to CONV_SHIFT[3] and the same dense
scales and shifts as A. For example, W[0][0][0][0] = -8 and W[0][0][0][1] = +7
make byte 0x0400 read 0x78.

The conv and dense groups hold only whether MODE is 5 or 7, the two modes of
topology B. A commit that changes MODE from a mode of topology A (0 to 4 or 6)
to 5 or 7 without new weights makes B read A's bytes as nibbles, and the other
way round. No check can see that, so software must write the weights of the
new topology in the same commit.

Commit
------

A commit copies the shadow into the active copies at a programmed crossing,
all units together from that crossing's point of view. Software writes the
shadow, writes the target crossing number to COMMIT_TARGET, and writes 1 to the
arm bit of COMMIT_CTRL.

* An arm with a target of 3564 or more is rejected at once. It drops any
  commit already armed, without setting cancelled, clears status bits 1 to 4
  and then sets rejected (target), so COMMIT_STATUS reads 0x08.
* Otherwise the commit is armed. It fires on the first token after the arm
  whose crossing number equals the target, however the counter gets there.
  A crossing reset that jumps over the target therefore delays the commit to
  the next time the counter reaches it.
* The target is taken from COMMIT_TARGET at the arm. Rewriting COMMIT_TARGET
  while a commit is armed changes what the register reads, but the armed
  commit keeps its target. The new value is used from the next arm on.
* When the target token starts (its cycle 0), the shadow is checked as
  described above. If the check fails the commit is rejected (rejected check),
  and no active copy changes.
* If it passes, the window opens. Each unit's group is copied from the shadow
  as the target token reaches it, so that crossing and every later one use the
  new values in every unit, and no crossing sees a mix. The groups are copied
  for use from these cycles of the target token: pattern 1, align 2, tag 4,
  calib 4, select 19, conv 37, dense 49, buffer 58, pack 58. The pattern
  group acts on later crossings than its copy suggests (see Commit of the
  pattern group). The window closes after
  the pack group is copied, and done is set.
* Writing the cancel bit drops an armed commit and sets cancelled. A cancel
  with nothing armed has no effect.
* An arm always drops any commit already armed first, so a second arm replaces
  the target without setting cancelled. Arm and cancel written together
  act as a cancel.

Register writes and the window
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Every register write, to the shadow or to a control register, is applied only in
a cycle at slot phase 3 to 9 that is outside a commit window. A write that
arrives at another time is held and applied at the first such cycle, in order.
In the cycle of a locking or relocking strobe the phase counter still holds its
old phase, and a write is applied there when that phase is 3 to 9.
The window runs from cycle 0 to cycle 57 of the target token, so a write that
meets it lands in the shadow after the pack group has been copied and is not
part of the commit. Writes of COMMIT_CTRL are held the same way, so an arm or a
cancel never meets an open window. The I2C timing minimum below allows at most
one write to wait at a time. Reads see the registers as they are, without a
held write.

A commit and a fast command on the target crossing both take effect on it. For
example, an output link reset on the target crossing starts training with the
new TRAIN_WORD and TRAIN_COUNT.

I2C target
----------

The target accepts:

* a write: START, address with R/W = 0, register address high byte, low byte,
  then any number of data bytes written to consecutive addresses, STOP;
* a read: START, address with R/W = 0, register address high and low byte,
  repeated START, address with R/W = 1, then data bytes from consecutive
  addresses until the controller answers NACK, STOP;
* a current-address read: START, address with R/W = 1, data bytes from the
  address after the last one accessed.

The register pointer is 0x0000 after reset and wraps from 0xFFFF to 0x0000.
The target acknowledges its own address, both register address bytes and
every data byte written. A different device address is not acknowledged and
the target waits for the next START. A START or STOP in the middle of a byte
abandons that byte.

Where a byte ends is counted in rising edges of SCL at the pin, from the START
or from the end of the last acknowledge bit. The byte is whole at its eighth
rise, and the middle of the byte is the SCL high phase after its first to
seventh rise. Because SDA may only move for a START or STOP after SCL has
risen, the rise before the condition clocks a bit of the byte like any other.
A controller that sends seven bits and then a STOP or a repeated START
therefore completes the byte with the condition, whose eighth bit is 0 before
a STOP and 1 before a repeated START. That byte is taken like every whole byte:
a data byte is written at the time given below, a register address low byte
sets the pointer, and a device address byte has no effect, since its
acknowledge never comes. The condition then ends the transfer in place of the
acknowledge bit, which is not clocked and not driven. For example, a write to
0x0109 whose data byte is cut by a STOP after the seven bits 1010110 writes
0xAC to TRAIN_COUNT, and a current-address read that follows starts at
HEADER (0x010A). A byte cut after one to six bits is dropped, and a register
address low byte cut that way leaves the pointer where it was.

The register pointer takes the new address only when the low byte of the
register address has been received. A transaction that ends after the high
byte, with a STOP or a repeated START, leaves the pointer where it was, so a
current-address read that follows continues after the last address accessed.
For example, after a read of 0x0108 and a cut write that sent only the high
byte 0x02, a current-address read returns TRAIN_COUNT (0x0109).

i2c_sda_oe goes low as soon as rst_n is asserted, without waiting for a clock
edge, so the target never holds SDA low through a reset. It stays low while
the core is in reset, and the target is idle when the core leaves reset. This
holds with SCL high or low when rst_n falls, in any bit of a byte and in an
acknowledge. A transfer that a reset cuts is not resumed: the target drives no
bit of it and acknowledges nothing until the next START, repeated or not.

The first START that the target answers is also counted at the pins. Take r as
the cycle in which rst_n rises at the pin, so that the edge ending r samples it
high first. The first cycle after reset is then r + 2, and a START whose SDA
falls at the pin in cycle r + 2 or later (SDA sampled high at the edge ending
the cycle before and low at the edge ending it, with SCL high) is answered like
any later one. A START whose SDA falls in cycle r + 1 or earlier happened while
the core was in reset, and the target does not take it, even though the
synchronizers and the filter below bring it to the target after the core has
left reset. The target then treats that transfer as one cut by a reset.

SCL and SDA are sampled in clk through two-flop synchronizers and a glitch
filter that ignores pulses shorter than 3 cycles. The target works when:

* SCL high and low phases each last at least 16 clk cycles;
* SDA changes at least 4 cycles after SCL falls and at least 4 cycles before
  SCL rises, except for START and STOP;
* in START and STOP, SDA changes at least 8 cycles after SCL rises and at least
  8 cycles before SCL falls.

The target changes i2c_sda_oe within 8 cycles after SCL falls at the pin.
Timing inside the block is fixed so that a testbench can predict every
access. With c the cycle in which SCL rises at the pin for the last bit of a
data byte written, the write is presented to the register bank in cycle c + 6,
and applied then or held as described under the commit. With c the cycle in
which SCL falls at the pin at the end of the acknowledge bit before a byte to
be read (the address acknowledge or the previous data acknowledge), the byte is
taken from the register in cycle c + 6.

A reset that meets one of these bytes is counted in the same cycles. The core
is in reset from the cycle in which rst_n falls at the pin to the last cycle
before the first cycle after reset. A written byte is dropped when the core is
in reset in any cycle from c to c + 6, and so is a byte to be read, which then
reads as all ones because no bit of it is driven. When the core is out of
reset from c to c + 6, the write is presented or the read byte taken in cycle
c + 6 as above. A reset after that drops a write that is still held, and
releases SDA at once in a read, so the controller sees the byte's bits that it
sampled before rst_n fell and ones from then on.

Pattern generator
-----------------

The pattern generator replaces the words of chosen input links with
crossings stored on chip, so that the aligner, the datapath and the back end
can be checked against known input without the front end. It holds
PATTERN_DEPTH = 16 entries, each the twelve link words of one crossing, and
the aligned word of crossing n on a link that selects the generator is word j
of entry E(n) = n mod PATTERN_LENGTH. Every generated word is therefore a
function of the crossing number alone, and a back end can predict it from the
frame's crossing tag.

Settings
~~~~~~~~

The generator's settings form the pattern group (see Configuration):

============== ===== ===== ===================================================
Field          Bits  Reset Meaning
============== ===== ===== ===================================================
PATTERN_SOURCE 12    0     bit j: link j takes its words from the generator
PATTERN_LENGTH 3     4     replayed entries, code c gives 2^c (1 to 16);
                           codes 5 to 7 fail the check (CHECK_STATUS bit 1)
PATTERN_SLIP   5     0     bit offset k at which the generated stream reaches
                           the aligner
PATTERN_HEADER 1     1     1: bits 31:28 of every generated word are replaced
                           by the marker and the expected tag, 0: the word
                           goes out as stored
============== ===== ===== ===================================================

With PATTERN_HEADER 1, bits 31:28 of the word generated for crossing n are
{1, t} with t = ((n - TAG_OFFSET) mod 3564) mod 8, the tag that the tag check
expects. TAG_OFFSET here is the pattern group's own copy. With PATTERN_HEADER
0 the stored word goes out unchanged, so header and tag errors can be played.

Generated words
~~~~~~~~~~~~~~~

The generated words enter at the aligner's capture through a select per link.
With slip k the word captured for crossing n on link j is

  {W(n)[31-k:0], W(n+1)[31:32-k]}

where W(m) is word j of the entry staged for crossing m, with its header
replaced when PATTERN_HEADER is 1. With k = 0 it is W(n). W(n) lies at
offset k (see Input words and alignment), so once the aligner has locked
there the aligned word of crossing n is W(n). Stored words that hold a copy
of the header at another offset meet the lock rule as words from a link do
(see Lock and loss): while the copy follows like the header the link stays
unlocked and flagged, a copy that follows on seven crossings beside a lock
drops it, and the copy wins a search only where the stored headers fail on
two crossings within three in a row. Everything after the capture is
unchanged and L stays 64.
A crossing without a strobe at its phase 0 is processed as usual: every word,
generated or not, is captured as zero and is not valid.

The generator reads one entry per slot, two crossings ahead. In the slot of
the token with crossing number m it reads entry ((m + 2) mod 3564) mod
PATTERN_LENGTH and stages it for crossing number (m + 2) mod 3564. A slot that
owns no token (see Time base) reads no entry. The entry staged for the token
after next is therefore right only when the crossing numbers run on without a
break. At the capture of each token the generator
compares the token's crossing number with the number its staged entries were
read for. An entry staged for another number, or staged in a slot in which the
generator did not own the pattern memory (see Pattern memory), is staged for
a wrong number. The wrap from 3563 to 0 is predicted and costs nothing. A
slot that does not own the memory stages an entry of zero words, with no header
put in and no parity failure. An entry that no slot has staged since reset is
not defined. The words of both are flagged like any word staged for a wrong
number, but the search sees them as captured.

For example, take PATTERN_LENGTH 16 and a crossing reset on the token after
crossing 7 (so that token is crossing 0, off the wrap). Entries 8 and 9 were
staged for crossings 8 and 9, and the tag of entry 8's header would be 0 like
the tag of crossing 0 expected after the reset, so nothing else would catch
the error. Crossings 0 and 1 take entries staged for wrong numbers and are
flagged as described below, and crossing 2 on takes entries 2, 3 and so on,
read in the slots of crossings 0 and 1.

Failures and flags
~~~~~~~~~~~~~~~~~~

Each stored word carries a parity bit, written with the word, that makes the
33 bits even. The parity is checked on the word as read, before its header is
replaced. A word of a link is flagged when its parity fails or its entry was
staged for a wrong number.

The aligned word of a crossing takes bits of one or two captured words, and
each captured word holds bits of W(n) (its bits 31:k) and, when k is 1 to 31,
of W(n + 1) (its bits k - 1:0). A link that selects the generator does not
deliver on a crossing whose aligned word takes any bit of a flagged word. It
gives four zero codes and, when enabled, sets the frame's link error flag,
exactly like a link whose header fails. It takes no part in the tag check on
that crossing. A flagged word does not change the search, the lock or the
loss count, which see the word as captured. With the aligner locked at the
slip's own offset k the aligned word of crossing n holds bits of W(n) only, so
a parity failure of W(n) flags crossing n alone, and a crossing reset off the
wrap flags the two crossings after it, as in the example.

GEN_ERROR_COUNT counts the crossings in which the word captured for at least
one link that selects the generator takes bits of a flagged word, once per
crossing, in cycle 4 of the crossing's token. It is 8 bits, saturates at 255
and is cleared by COUNTER_CLEAR bit 6. Words captured without a strobe hold no
generated bits and are never flagged or counted.

Pattern memory
~~~~~~~~~~~~~~

The pattern memory is a one-port RAM of 128 rows of 64 bits. Entry e takes
rows 8e to 8e + 7. Row 8e + r, for r from 0 to 5, holds word 2r in bits 31:0
and word 2r + 1 in bits 63:32. Row 8e + 6 holds the parity bit of word j in
bit j. Row 8e + 7 is not used. The memory is not reset and not protected
beyond its parity.

Software reads and writes it one byte at a time through the pattern window:

================== =============================================================
Address            Content
================== =============================================================
0x0800 + 64e + 4j  byte 0 (bits 7:0) of word j of entry e, j from 0 to 11
 + b               byte b (bits 8b + 7 to 8b) for b from 1 to 3
================== =============================================================

Addresses of the window from 0x0800 to 0x0BFF whose offset within its 64
bytes is 48 or more are not mapped. The generator owns the memory while any
bit of the pattern group's PATTERN_SOURCE is 1. An access to a mapped byte
while the generator owns the memory is refused: a write has no effect, a read
returns 0, and PATTERN_STATUS bit 1 is set. An unmapped byte reads 0 and
ignores writes whether the generator owns the memory or not, and it never
sets PATTERN_STATUS bit 1. It stays set until reset or a write of 1
to COUNTER_CLEAR bit 7. PATTERN_STATUS bit 0 shows whether the generator owns
the memory.

An access is judged in the cycle in which it would use the memory port. A byte
to be read, taken from the register in cycle c + 6 (see I2C target), has its
row read in cycle c + 5, so it is refused when the generator owns the memory
in cycle c + 5. A byte write is a read-modify-write of its data row and of the
entry's parity row. With a the cycle in which the write is applied (see
Register writes and the window), the data row is read in cycle a, the parity
row in a + 1, the data row written in a + 2 and the parity row in a + 3. The
write is refused when the generator owns the memory in cycle a. The new parity
bit is computed from the whole new word. A reset that falls in cycle a + 3
leaves the word's parity wrong when the write changed it, and the word is then
flagged when it is replayed.

Software therefore loads and checks the patterns with every link on the
deserializer, commits the sources, and reads the patterns back after the run.

Commit of the pattern group
~~~~~~~~~~~~~~~~~~~~~~~~~~~

The pattern group is copied later than the other groups, because entries are
read two crossings ahead and the select acts at the capture, before the check
at the target token. It is copied in cycle 1 of the target token T, and the
copy drives the reads, the select, the slip, the header and the ownership of
the memory from then on:

* the capture select and the slip change from the capture of T + 1;
* the entries of crossings T + 2 on are read with the new settings, in the
  slots of T and later, so every aligned word from T + 2 on is generated under
  the new settings and every earlier one under the old;
* a link whose source changes, or that selects the generator after the commit
  while PATTERN_SLIP changes, restarts its search on T + 1, as an input link
  reset does for every link, but at the lock decision of T + 1 its words
  captured before T + 1 become not valid and that crossing is not counted, so
  its search counts from T + 3, the first crossing whose three words all come
  from the new stream. The link delivers nothing, and sets the link error
  flag when enabled, until it has locked on the new stream.

For example, take a commit with target 1000 that switches link 3 to the
generator with PATTERN_LENGTH 4, PATTERN_SLIP 8 and PATTERN_HEADER 1, while no
link used the generator before. The group is copied in cycle 1 of token 1000,
which still captures link 3 from the deserializer. Token 1001 captures the
generated stream, and link 3 restarts its search on it. The entry staged for
1001 was read in the slot of 999, when the generator did not own the memory,
so it is staged for a wrong number: crossing 1001 is counted in
GEN_ERROR_COUNT. Entry 2 is read for crossing 1002 in the slot of 1000 and
entry 3 for 1003 in the slot of 1001. Link 3's search counts from 1003, whose
three captured words are those of 1001 to 1003, and at offset 8 the header
of 1003 follows that of 1002 and qualifies. With LOCK_N 3, link 3 locks and
delivers again from crossing 1005 when 1003, 1004 and 1005 are quiet, each
led by offset 8. That is within the bound of max(LOCK_N, 3) + 2 crossings
from 1001, the first crossing captured from the generator. The lock is later if another offset
qualifies on 1003, or on two crossings in a row.

A commit that changes only PATTERN_LENGTH or PATTERN_HEADER restarts no link.
Crossing T + 1 is generated under the old settings and T + 2 under the new,
and the replay runs on without a relock.

Snapshot buffer
---------------

The snapshot buffer records the input words or the output frames of a run of
consecutive crossings around a trigger, for software to read over I2C. It
holds SNAPSHOT_DEPTH = 16 entries, each one crossing of one source, in a
one-port RAM of 128 rows of 64 bits, entry e in rows 8e to 8e + 7. The
snapshot never drives a frame.

Settings and control
~~~~~~~~~~~~~~~~~~~~

The settings are registers in upset-hardened cells, read by the snapshot at
the arm, so a run keeps the settings it was armed with:

================== ===== ===== ================================================
Register           Bits  Reset Meaning
================== ===== ===== ================================================
SNAPSHOT_SOURCE    1     0     0: input words, 1: output frames
SNAPSHOT_TRIGGER   7     0     trigger kinds, see below
SNAPSHOT_POST      4     0     entries written after the trigger entry
SNAPSHOT_CROSSING  12    0     crossing number of the crossing trigger
================== ===== ===== ================================================

SNAPSHOT_TRIGGER bits:

==== ============================================================ ============
Bit  The entry's crossing triggers when                           Sources
==== ============================================================ ============
0    its crossing number equals SNAPSHOT_CROSSING                 both
1    an enabled link does not deliver                             input words
2    it is a data frame with the link error flag                  output frames
3    it is a data frame with the zero-sum flag                    output frames
4    it is a data frame with the truncation flag                  output frames
5    it is a data frame with the strobe error flag                output frames
6    it is a data frame that fails the output self-check          output frames
==== ============================================================ ============

The frame flags are those defined for the frame whether or not the table
enables the error flags field (see Frame counters). A manual trigger is
written over I2C to SNAPSHOT_CTRL and works with both sources.

SNAPSHOT_CTRL (write only) has bit 0 arm, bit 1 trigger and bit 2 stop. Its
bits act in that order when written together, in the cycle in which the write
is applied:

* An arm with a trigger kind that the source cannot see is refused: nothing
  else changes and SNAPSHOT_STATUS bit 4 is set. Any other arm clears bits 1
  to 4 of SNAPSHOT_STATUS, marks every entry empty, sets the ring pointer to
  entry 0, reads the settings and arms the buffer, whether or not a run was
  armed or done before.
* A trigger while armed and not yet triggered requests a manual trigger, which
  the next entry to end takes. Otherwise it has no effect.
* A stop while armed ends the run: the buffer is no longer armed, sets done,
  and writes no row after this cycle. The entry being written is not
  completed and stays empty, and a pending manual trigger is dropped. When
  the ring held 16 valid entries, that entry was the oldest of them, so
  SNAPSHOT_VALID drops to 15. A stop while not armed has no effect.

Capture
~~~~~~~

Once armed, the buffer writes every crossing of its source into the entry at
the ring pointer and then advances the pointer modulo 16, from the first
entry that starts after the cycle of the arm. Each entry is written at fixed
cycles and ends with its last row:

============== ============================== ======================
Source         Rows, one per cycle            Entry ends in
============== ============================== ======================
input words    rows 0 to 5 in cycles 1 to 6   cycle 7 of the token
               of the token, row 7 in cycle 7
output frames  rows 0 to 7 in cycles S + 4    cycle S + 11
               to S + 11
============== ============================== ======================

S is the cycle of the frame's m_link_strobe. Input entries are written for
every token and output entries for every frame, training frames included. In
the cycle in which an entry ends, the buffer counts it as written, decides its
trigger, and, when triggered, counts it toward the post entries, all before an
arm, trigger or stop applied in the same cycle. An entry triggers when the
buffer is not yet triggered and a manual trigger is pending or one of the
enabled kinds of SNAPSHOT_TRIGGER holds for its crossing. The first trigger
fixes the trigger entry and its crossing number. Once SNAPSHOT_POST entries
after the trigger entry are written, the buffer is done: it is no longer
armed and writes nothing more. With SNAPSHOT_POST 0 the trigger entry is the
last one written. The ring then holds
up to 15 - SNAPSHOT_POST entries before the trigger entry, fewer when the
trigger came early, the trigger entry, and SNAPSHOT_POST entries after it.

Entry layout
~~~~~~~~~~~~

An entry is read as 128 bytes, byte b in row b / 8 at bits 8 (b mod 8) + 7 to
8 (b mod 8) of the row. Bytes that the table below does not name read 0.

Input words:

============ =================================================================
Bytes        Content
============ =================================================================
4j to 4j + 3 the word captured for link j (after the select), least
             significant byte first, j from 0 to 11
56, 57       crossing number, bits 11:8 in bits 3:0 of byte 57
58           bit 0: the words were captured with a strobe (valid)
59, 60       bit j (j in 8 to 11 as bits 0 to 3 of byte 60): link j's captured
             word takes bits of a word that failed its parity
61, 62       the same for a word of an entry staged for a wrong number
============ =================================================================

Output frames:

============ =================================================================
Bytes        Content
============ =================================================================
4k to 4k + 3 the word sent on link k, least significant byte first, k from 0
             to MAX_LINKS - 1, including any CRC and upset report bits
56, 57       crossing number of the frame's token
58           bit 0 training frame, bits 4:1 the frame's link error, zero-sum,
             truncation and strobe error flags, bit 5 the output self-check
             failed; bits 5:1 are 0 in a training frame
============ =================================================================

At MAX_LINKS 14 the words fill bytes 0 to 55, so both layouts keep the
crossing number at byte 56.

Status
~~~~~~

================================ ==============================================
Register                         Content
================================ ==============================================
SNAPSHOT_STATUS                  bit 0 armed, 1 triggered, 2 done, 3 a window
                                 read was refused, 4 an arm was refused
SNAPSHOT_TRIGGER_ENTRY           bits 3:0: the trigger entry
SNAPSHOT_VALID                   bits 4:0: entries written in the run, at most
                                 16
SNAPSHOT_NEXT                    bits 3:0: the ring pointer, the next entry to
                                 write
SNAPSHOT_TRIG_CROSSING_LO, HI    crossing number of the trigger entry, bits
                                 11:8 in 3:0 of the high byte
================================ ==============================================

Bits 3 and 4 of SNAPSHOT_STATUS are sticky until the next arm that is not
refused, or reset. The valid entries are the SNAPSHOT_VALID entries before the
ring pointer, so the oldest is entry (SNAPSHOT_NEXT - SNAPSHOT_VALID) mod 16.
The trigger entry and trigger crossing read 0 until the first trigger of a
run. A reset leaves the buffer idle, not armed, with every entry empty and
every status field 0.

Snapshot window
~~~~~~~~~~~~~~~

Software reads entries through the snapshot window once the buffer is no
longer armed. Byte b of entry e is at 0x1000 + 128e + b, from 0x1000 to
0x17FF. Writes to the window have no effect. A byte to be read, taken in cycle
c + 6, has its row read in cycle c + 5, and the read is refused when the
buffer is armed in cycle c + 5: it returns 0 and sets SNAPSHOT_STATUS bit 3. A
read of an entry that is not one of the valid entries returns 0.

For example, after an arm with SNAPSHOT_SOURCE 1, SNAPSHOT_TRIGGER 0x04 and
SNAPSHOT_POST 2, take a link lost from crossing 500 on, with entries written
for crossings 480 to 502. Entries 0 to 15 take crossings 480 to 495, the
pointer wraps, and crossing 500 goes into entry 4. Crossing 500 is the first
data frame with the link error flag, so entry 4 is the trigger entry, its
crossing 500, and the run is done after crossings 501 and 502 in entries 5
and 6. SNAPSHOT_VALID reads 16, SNAPSHOT_NEXT 7, and the oldest entry is 7
(crossing 487).

Radiation hardening
-------------------

Every configuration bit, shadow and active, is an upset-hardened cell that
corrects a flip of one of its three copies within a cycle. Control state (slot
phase and strobe state, token line, crossing and orbit counters, aligner lock
state and run counters, commit machine, I2C target state, counters) is held in
three voted copies, each refreshed from the vote every cycle. Each corrected
flip is counted: once per cycle with any configuration mismatch in
UPSET_CONFIG_COUNT, and once per cycle with any control-state mismatch in
UPSET_CONTROL_COUNT. It is also reported in the frames (see Upset report).

A single flip in any of these cells changes no output but three. It sets the
report bit of its own region in the one or two data frames whose windows hold
its mismatch, where the report field is enabled. It changes the frame CRC of
those frames, which stays the CRC of the frame as sent, where that field is
enabled. And it changes the upset counters that I2C reads. Where the
snapshot buffer captures output frames, the same report and CRC bits of the
captured frames change in what its window reads. Every other bit of every
frame, every frame strobe and every other register read are as without the
flip.

Datapath registers are not protected. Each holds one crossing's data and is
overwritten within two crossings, so an upset there can spoil at most the
current and the next crossing. The pattern generator's staged entries are
datapath in this sense. The pattern memory is protected by its parity only,
so a flipped bit there makes its word fail on every replay until it is
written again, each time flagged. A flipped bit of the snapshot memory spoils
one captured bit and no frame.

The register that gathers the upset report between data frames is not
protected either. It is reset and ORed into rather than overwritten, so a
flip there can add a false report bit or drop a true one, in one data frame
only.

In the threshold-sum mode the data of a crossing is its record, and an upset
may spoil the records of the current and the next crossing wherever in the
stream they leave. A bit flipped in a record before it is appended to the
buffer travels with the record, and spoils the one frame that takes that bit
from the queue, up to BUF_DEPTH + 1 crossings after the record's own crossing.
An upset never makes a record longer than the crossing's record without it.
This covers every register from the threshold compare to the buffer's rows: the
record's address map and cell count in every copy that the pipeline keeps of
them, the record's length, and the cut of the record to its free space. A flip
there may spoil the contents of the record or shorten it, and the record's cell
count is set to match the cells appended. Such a record must never look whole.
The payload buffer judges every record it receives in the threshold-sum mode by
three values:

* the population count of the record's address map as the buffer receives it;
* the record's cell count field (bits 12 to 17);
* the number of cells that the record's length gives, where the length is the
  one from the selector's separate count chain and k cells are given when the
  length is at least 69 + 7 x k.

The three agree when the map count equals the count field and the length is
exactly 69 + 7 x count. When they do not all agree, the record is cut to the
smallest of the three, or to fewer cells if its free space holds fewer. It then
carries that many cells, the energy codes of its first that many slots, its map
keeps only that many of its set bits from the lowest address up, and its count
field equals that number. Its own truncation flag (record bit 18) and the
truncation flag of frame n, the frame of its own crossing, are set, as for a
record cut to its free space, even when no cell is lost. For example, a record
of crossing n with cells 3 and 9 has count 2 and length 83. If its map bit 5 is
flipped on its way to the buffer, the map count is 3, so the record is cut to 2
cells, keeps map bits 3 and 5 with the codes of its first two slots, and it and
frame n are flagged. If its map bit 9 is cleared instead, the record is cut to
cell 3 alone, with count 1 and a length of 76. A flip in the record's bits after
that, on their way into the buffer's rows, travels with the record as a flipped
bit like any other, even where it is a bit of the count. An upset before the
compare, such as a flipped energy that changes which cells pass, acts as a
different crossing: the record is that of the changed energies, whole and of
its own length, and the later records follow it as after any other record.
Where the upset changes the length of one of these records, every later record
moves to other bit positions and frames but must arrive intact, at the place
that the record pointers of the frames give. The other fields (header, crossing
tag, mode, error flags, module sum) and the idle bits may be wrong only in the
frames of the current and the next crossing. A later record must therefore
never be cut because of the upset, and no later frame may gain a truncation
flag. A record that the upset shortens leaves more room, so a later record
that would have been cut without the upset can fit whole, and its frame then
carries it whole and without the flag.

A bit already queued in the buffer (the partly filled tail row or a RAM row)
is data of its record too. A flip there travels with that record and spoils
the one frame that takes the bit, up to BUF_DEPTH crossings later. The rows
have no error correction.

In the automatic modes the choice and the record that a frame carries are
datapath too, and an upset there may spoil the frame of its own crossing only.
A flipped choice sends the latents where the record was due, or the crossing's
own record where the latents were due, in either case with the mode field that
matches the payload. Two cases must still reach the back end flagged:

* the population count of the record's map as the payload buffer receives
  it, the record's count field and its length (from the selector's separate
  count chain) do not all agree, so a map bit flipped after the selector
  counted it is caught too;
* the record is longer than P, which the table check rules out unless the
  choice or the length was upset.

In both the frame carries the record cut to no cells: its crossing number and
its link and strobe error bits as they are, count 0, an empty map, its own
truncation bit set and zeros from payload bit 69 up. The frame's truncation
flag is set. The two mode field codes of each automatic mode (0 and 6 in mode
6, 5 and 6 in mode 7) differ in two bits, so one flipped bit of the mode field
gives a code that the mode never sends.

The frame CRC is computed from the frame as assembled, in the last stage
before the output register. An upset in the datapath before that stage
therefore leaves a frame whose CRC is right for what it carries, and spoils
no more than the rules above allow. A flip in the output register, or in a
register of the CRC stage, gives a frame whose CRC fails, so the back end
sees it: such a frame is detected, not propagated. If the flip is in the
output register in cycle S + 2, the self-check counts the frame once in
CRC_MISMATCH. A flip later in the slot spoils the frame on the link for the
rest of the slot, but the self-check does not see it. The five frame
counters and their latched high bytes are control state in three voted
copies. The pulses that carry each frame's flags to them are datapath, so an
upset there can miscount one frame.
