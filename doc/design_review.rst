Design review
=============

The plan was reviewed before design work by reviewers who had only the
requirements and the plan, in three passes: ordinary operation, limits and
errors, and the budgets. A second review of the plan added the cases R1 to R5.
The later features were reviewed the same way before their design: rows 11
and 12 come from the review of the second encoder topology, rows 13 to 16
and note n2 from that of the automatic mode choice, rows 17 to 21 and note
n4 from that of the frame CRC and the upset report, and rows 22 to 28 from
that of the pattern generator and the snapshot buffer. Note n3 was found
while the automatic mode choice was designed.
Each row gives the failing case, its severity, the fix that the design carries
and the test or run that covers it. Test names are those of ``make test``
(``top_*`` are top-level tests, ``tb_*`` unit and block testbenches).

Findings
--------

.. list-table::
   :header-rows: 1
   :widths: 4 30 7 30 29

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 1
     - A steady pedestal code puts marker 1 and tag 0 at a fixed offset on
       every crossing, so with "tag 0 always follows" the aligner could lock
       to payload and send shifted cells.
     - high
     - A tag follows only if it is one more modulo 8, or 0 after 3. Lower
       offset wins a tie. Every captured word carries a valid bit, and the
       zero words of reset and of a missing strobe are not valid, so they
       never pass as tag 0. The lock bound counts from the first valid word
       or the last off-wrap crossing reset. LOSS_N is at least 2.
     - tb_aligner (steady patterns never lock, lock bound at all 32 offsets,
       tie), tb_mt_link_aligner (steady word with tag 1 at LOCK_N 1 after
       reset and around a missing strobe), link_lock_steady,
       top_crossing_reset_off_wrap
   * - 2
     - Threshold-sum with 800 bits queued and a commit that shrinks P from
       320 to 64: even an empty record no longer fits.
     - high
     - A commit in threshold-sum mode that changes P or the table discards
       the queue and flags truncation in the first new frame.
     - top_threshold_shrink_p (P shrinks with records queued, a field start
       moves, P grows back), tb_mt_payload_buffer (each discard event),
       tb_mt_cfg_rad (the discard pulse)
   * - 3
     - Strobes at phases 0 and 6 every slot relocked the time base back and
       forth and no frame ever left.
     - high
     - Relock only after four slots with the strobe at one new phase and none
       at the locked phase. A relock moves the phase, restarts nothing and
       flags the tokens in flight.
     - top_strobe_doubled, top_relock, tb_mt_time_base
   * - 4
     - A relock inside a commit window left later units on old values, and a
       target of 3700 never matched, holding writes for ever.
     - high
     - No restart on relock. Targets of 3564 or more are rejected at arming,
       an armed commit can be cancelled, and the window closes after the
       packer has copied.
     - top_target_3564, top_cancel, top_write_in_window, top_commit_live,
       tb_mt_cfg_rad
   * - 5
     - Mode or P carried down the pipeline in unprotected flops: one flip
       could fake a mode exit or overrun a field.
     - high
     - A field read by several units is kept as one active copy per reading
       unit, every bit an upset-hardened cell.
     - top_commit_live (every group changes on the target crossing),
       ``make upsets UPSET_ALL=1`` (a flip in any copy of every active
       configuration cell is corrected and counted, with no wrong word)
   * - 6
     - A 17-bit reciprocal by radix-2 needs 15 or more stages, so L reaches 68.
     - high
     - A 13-bit reciprocal with 12 fraction bits by a radix-4 recurrence, 3S
       formed once, module sum kept in carry-save form during calibration.
     - tb_mt_normalizer, top_encoder_long. ``make synth`` at 520 MHz, slow
       corner, before layout: the normalizer's worst setup slack is
       +103.2 ps (token line into a fraction multiplier), the lowest of the
       block, with no endpoint failing. ``make pnr`` on commit 176308d: the
       normalizer's layout has +82.6 ps at WC, from the token line into a
       fraction multiplier register.
   * - 7
     - Two 23 to 25-bit carry-propagate adds in one stage take about 2.0 ns
       against 1.92 ns.
     - medium
     - Two carry-propagate adds share a stage only up to 16 bits. Wider sums
       use carry-save compression with one carry-propagate add per stage.
     - By construction in the calibration and normalizer. ``make synth``
       before layout: worst setup slack +679.7 ps in the calibration
       (u_unpack_calib) and +103.2 ps in the normalizer.
   * - 8
     - After an input link reset, a record with count 0 leaves in a later
       frame whose link error flag is clear, so the back end reads "nothing
       above threshold" from a clean frame.
     - high
     - Each record header carries its own crossing's link and strobe error
       flags.
     - top_threshold_link_loss (records of a lost link's crossings carry its
       flag), top_threshold_long
   * - 9
     - An output link reset with 600 bits queued drains the buffer under the
       training words, losing records without a flag.
     - high
     - An output link reset discards the queue and flags truncation in the
       first data frame after training.
     - top_out_link_reset, top_threshold_out_link_reset (a single reset, a
       reset during training and TRAIN_COUNT 0, with records queued)
   * - 10
     - The record pointer had no place in the table, so nothing placed it and
       the check never tested it.
     - medium
     - The record pointer is its own field kind with a start bit, required in
       threshold-sum mode and covered by the table check.
     - tb_mt_cfg_rad (the pointer rule of the check), top_threshold_long
       (the pointer of every frame read back by the testbench's stream
       reader), the cfg_check_fields proof of ``make formal``
   * - 11
     - The adder trees were one bit short for the high Booth digit. Weight
       -8 gives d1 = -2, so the term 4 d1 x is -2,040 at x = 255 and needs
       12 bits signed. A 16-bit tree wraps an all -8 sum of -55,080 to
       +10,456, so an activation that should be 0 comes out as 8 or 255,
       and nothing flags it.
     - high
     - The width of every term is stated, and the trees are exact at 17 bits
       in the convolution and 16 bits in the dense unit whatever ACC_W is.
       Only the exact sum is clamped to ACC_W.
     - tb_mt_conv_engine and tb_mt_dense_quant (the finding 11 cases),
       top_encoder_b_* (the mode 5 cases)
   * - 12
     - With the mode field disabled in the table, modes 0 and 5 send frames
       of the same layout. A commit to mode 5 that is delayed or rejected
       leaves the back end reading the latents of one network as those of
       the other, and nothing flags it.
     - high
     - The table check requires the mode field in modes 0 and 5 (CHECK_STATUS
       bit 4), so such a commit is rejected and every frame names its
       network.
     - tb_mt_cfg_rad (commits refused without the mode field in mode 0 and
       in mode 5), the cfg_check_fields proof of ``make formal``,
       top_encoder_b_* (a refused commit in mode 5)
   * - 13
     - In mode 7, with record frames sent as code 7 and latents as code 5, a
       flip of mode bit 1 in the packer turns a record frame into a frame of
       code 5, and the back end reads an 83-bit record as 16 plausible
       latents with nothing flagged.
     - medium
     - Record frames carry mode code 6 in both automatic modes and code 7
       never appears in a frame. The two codes of each mode (0 and 6, 5 and
       6) differ in two bits, so one flipped bit gives a code that the mode
       never sends.
     - top_auto_upset_mode_field (each bit of the packer's mode value
       flipped in modes 6 and 7), the field_place_frame proof, the packer
       checker's record and latents frame assertions, tb_mt_packer
   * - 14
     - Threshold-sum with three records queued and a commit to mode 6 whose
       table enables only the mode and payload fields. The commit is
       accepted, frame T owes the truncation flag but has no field to carry
       it, and the records vanish unmarked. A lost link or a zero sum is
       not flagged either.
     - medium
     - Modes 6 and 7 require the error flags field (CHECK_STATUS bit 4).
       AUTO_MAX_CELLS 48 still fits at 13 links (412 of 416 bits), and at 4
       links the largest value is 7.
     - top_auto_refused (flags, mode and payload field off), top_auto_commits
       (commits from threshold-sum with records queued, the flag in the first
       frame), tb_mt_cfg_rad, the cfg_check_fields proof
   * - 15
     - Mode 6, P = 142, AUTO_MAX_CELLS 10. An upset of the choice sends a
       30-cell record of 279 bits, cut at bit 142 with count 30 and 30 map
       bits set, so the back end reads 137 bits of other fields as energies.
     - low
     - A record whose count and length disagree, or one longer than P,
       leaves as its header alone (count 0, an empty map, its own truncation
       bit set, zeros from bit 69), and the frame's truncation flag is set.
       The cut does not depend on the choice, and the packer sets the flag
       from the choice register and the buffer's cut flag together.
     - top_auto_upset_disagree and top_auto_upset_long with the planted bugs
       auto_disagree_uncut and auto_cut_unflagged, top_auto_upset_map, the
       payload_buffer_whole proof, tb_mt_payload_buffer (disagreeing count,
       count chain and length, records over P), the buffer checker's
       a_bad_record_header
   * - 16
     - The record is valid at position 59 and the payload is due at 60, but
       the count and length check, the compare with P, the choice and a
       select that fans out to about 445 bits had no stage planned.
     - low
     - One stage at 59. The choice compares the selector's registered
       count-chain count with AUTO_MAX_CELLS, beside the two checks, the
       length mask and the select into the buffer's payload register and
       its two choice flops. The packer reads them at 60 and keeps its own
       stages, so L stays 64.
     - ``make synth`` (+506.7 ps at the buffer's payload register at the
       slow corner), ``make pnr`` (on commit 176308d the buffer's worst WC
       path, +133.7 ps, is this stage's length compare into the payload
       register), the scoreboard's latency check in every top_auto_* case
   * - 17
     - MAX_LINKS 4, OUT_LINKS 1 and link 0 = 0x00000002 before the CRC. The
       CRC taken link 0 first is 0xA482, but fixed XOR trees over the whole
       128-bit frame with links 1 to 3 masked give 0xE0CC. In that order the
       weight of a bit depends on OUT_LINKS, and a self-check built the same
       way agrees with the wrong value.
     - high
     - The message runs from frame bit 32 x OUT_LINKS - 1 down to bit 0, so
       frame bit b always weighs x^(b + 16) mod G. Links from OUT_LINKS up
       are leading zeros, and the initial value adds one of MAX_LINKS
       constants picked by OUT_LINKS.
     - the model's CRC against binascii.crc_hqx at every OUT_LINKS from 1 to
       14 (test_crc), the scoreboard's own CRC check of every data frame,
       top_crc_out_links at the defaults and at 14 links, top_crc_positions,
       tb_mt_packer (every OUT_LINKS from 1 to MAX_LINKS)
   * - 18
     - The CRC stage at position 63 with the fill, the link mask, XOR trees
       of about 220 inputs, a placement shifter and the OR is about 20 logic
       levels, 2.3 to 2.7 ns at the slow corner against 1.63 ns.
     - high
     - The CRC field starts on a multiple of 16, so the remainder is placed
       by an AND with a static half-word enable. The idle fill and the
       training word are chosen at 62, so 63 holds only the masked trees,
       the constant of OUT_LINKS and the OR. L stays 64.
     - the packer alone at 85% of the period (+618 ps on the CRC stage,
       +170 ps worst), ``make synth``, ``make pnr``, the scoreboard's latency
       check in every top-level case
   * - 19
     - Report at bits 115 to 118 and CRC at 119 to 134. An aligner copy
       flipped before frame n takes its values sets report bit 2, and the CRC
       changes by that bit's weight, 0x6EF6, which flips 11 more frame bits.
       A containment rule of "no output changes" fails a correct design.
     - medium
     - A single flip in a protected cell may change only its region's report
       bit, in the one or two data frames whose windows hold its mismatch, a
       CRC field that stays the CRC of the frame as sent, and reads of the
       upset counters (specification, "Radiation hardening"). The
       containment proof masks the CRC field and leaves its consistency to
       the CRC proofs, and the upset campaign compares every frame with the
       model's frame with the expected report and CRC.
     - the report containment proof (``report_contain``), ``check_voters``
       (mismatches reach only the counters and the report stages),
       ``make upsets-protected`` with the report and CRC fields on,
       top_report_capture_edges, top_report_two_regions
   * - 20
     - The report's accumulator as unreset datapath: a power-up value 0101
       survives reset and is ORed into, so frame 0 reports regions 0 and 2
       with no upset, and the X-start gate run has X in the report and in all
       16 CRC bits.
     - medium
     - The 4-bit accumulator has a synchronous reset to 0 and stays
       unprotected. The first data frame reports mismatches from the first
       cycle after reset on.
     - top_report_reset_start (random start, field on from the first data
       frame), ``make gate-xstart`` on report_modes, the packer checker's
       accumulator check after reset, tb_mt_packer
   * - 21
     - rst_n rises inside the sampling spread of the three synchronizer
       chains. Two release at edge k and the third at k + 1, and their
       one-cycle disagreement is counted in UPSET_CONTROL_COUNT and would set
       report bit 1 in the first frame.
     - low
     - Two voted settle flops per chain hold the chain mismatch off during
       reset and for the two cycles after the voted release, in the report
       and in UPSET_CONTROL_COUNT alike. A flip of a settle flop is itself
       reported.
     - top_report_sync_late, tb_mt_reset_sync (one chain an edge late at
       half of 1,000 releases), the synchronizer proof (``flip_reset_sync``)
   * - 22
     - With PATTERN_SLIP 8 the aligned word of crossing 100 takes its bits
       31:24 from the word captured for crossing 99, when only crossing 99's
       entry is staged. Either the header carries crossing 99's tag and
       every frame is tag-flagged, or cell 4j's exponent comes from the
       previous entry unflagged.
     - high
     - The word captured for crossing n is {E(n)[31-k:0], E(n+1)[31:32-k]}.
       Two entries are staged at every capture and one entry is read per
       slot, two crossings ahead. A parity failure flags every crossing
       whose aligned word takes bits of the word.
     - top_pattern_lengths (slips 0, 1, 8 and 31), tb_mt_pattern_gen
   * - 23
     - A commit at 1000 switches every link to the generator with
       PATTERN_LENGTH 4. Entry 0 must be read in slot 999 and selected at
       cycle 0 of token 1000, before the check and before any group copy,
       and a length change at 1004 replays entry 0 instead of 4, unflagged.
     - high
     - The pattern group is copied in cycle 1 of the target token T. The
       select and slip change from the capture of T + 1 and the entries
       from T + 2. A change of a link's source or slip restarts its search
       on T + 1, so no crossing is delivered from two streams.
     - top_pattern_switch (sources, slips and the length switched under
       traffic, with and without a relock), tb_mt_cfg_rad (the group's copy
       cycle)
   * - 24
     - PATTERN_LENGTH 16 and a crossing reset on the token after crossing
       7. Entry 8 was staged, the token is crossing 0, the tag is 0 either
       way, so the tag check passes and the frame carries entry 8's cells
       with no flag.
     - high
     - At every capture the generator compares the token's crossing number
       with the number its entries were staged for. The crossings staged
       for wrong numbers (two at most) deliver zero cells with the link
       error flag and are counted in GEN_ERROR_COUNT. The wrap is
       predicted.
     - top_pattern_crossing_reset (on and off the wrap, a missing strobe),
       the planted bug prediction_unchecked, the generator's prediction
       proof
   * - 25
     - Input words, trigger on truncation, SNAPSHOT_POST 0. Frame 1000's
       flag is known in slot 1004, by which time entries 1001 to 1004 are
       written, so the ring holds 11 crossings before the trigger, not 15,
       and a trigger soon after the arm names an entry never written.
     - high
     - Every trigger is decided while its own entry is written: manual and
       crossing number triggers with both sources, a non-delivering enabled
       link with input words, the frame flags and the self-check with output
       frames. Other pairs are refused at the arm with a status bit.
     - top_snapshot_triggers (every allowed pair and a refused one),
       tb_mt_snapshot, the snapshot's stop proof, the planted bug
       snapshot_post_overrun
   * - 26
     - With 12 x 33 bits packed over 7 rows, word 1's byte 3 spans rows 0
       and 1 and its parity sits in row 1, so a byte write touches two
       rows.
     - low
     - Rows 0 to 5 of an entry hold two words each and row 6 the twelve
       parity bits. A byte write is a read-modify-write of its data row and
       of the parity row. A reset between the two leaves a parity failure,
       flagged on replay.
     - top_pattern_parity (a flipped bit of the memory), the planted bug
       parity_unchecked, tb_mt_pattern_gen (the read-modify-write)
   * - 27
     - A byte taken at c + 6 needs its row read earlier. The snapshot stops,
       or the generator gives up the memory, between the read and c + 6.
     - low
     - A window access is served or refused by the state in the cycle in
       which it uses the port: c + 5 for a read, the cycle in which a write
       is applied for a write. The specification states both.
     - top_pattern_refused (accesses in the cycle in which ownership
       changes), top_snapshot_triggers (reads while armed), tb_mt_cfg_rad
   * - 28
     - With the report on and output frames captured, a corrected flip
       changes report and CRC bits that a window read returns, which the
       containment exceptions left out, while "the snapshot's status" was an
       exception although a corrected flip must never reach it.
     - low
     - The exceptions are the region's report bit, the CRC over it, the
       upset counters, and their copies in captured output frames read over
       I2C. All snapshot status and sticky bits are voted registers in
       region 3.
     - ``make upsets`` with the generator running and a snapshot armed,
       report_contain and the voter check with the new units in place
   * - n1
     - The dense product with the 4-bit scale needs ACC_W + 4 bits.
     - low
     - The dense unit sizes the product from the ReLU of the clamped sum,
       min(ACC_W, 16) - 1 bits, and the 4-bit scale. Since topology B the
       trees are 16 bits at every ACC_W, so above ACC_W 16 the product is
       narrower than ACC_W + 4 bits with the same results.
     - tb_mt_dense_quant at ACC_W 14, 16 and 24, top_params
   * - n2
     - A zero-sum crossing at or below AUTO_MAX_CELLS must leave as an empty
       record with the zero-sum flag, and a flipped choice that sends a
       record within P sends the crossing's true record, so only the choice
       is wrong.
     - low
     - Both follow from the design as it is. The specification states them.
     - top_auto_zero_sum, top_auto_upset_long
   * - n3
     - At 5, 7 and 12 links a valid record in mode 6 or 7 can be two bits
       longer than the threshold-sum stream's payload width (153 bits against
       151 at 5 links), because the record pointer field is not required
       there.
     - medium
     - The buffer's payload output is as wide as the longer of the stream's
       payload and the longest whole record that a frame with the mode and
       flags fields can hold.
     - none: no top-level case or lint set runs at 5, 7 or 12 links (a
       Verilator lint at 5 links was clean), a listed known issue
   * - n4
     - A flagged-frame counter saturates about 1.6 ms after a link is lost,
       and frames counted between a read and the clear that follows are
       lost.
     - low
     - Both are stated in the specification ("Frame counters"), with a
       clear that meets a count taking it away.
     - top_frame_counter_clears, tb_mt_event_counters (saturation at
       65,535, a clear in the cycle of an event)

Second review
-------------

.. list-table::
   :header-rows: 1
   :widths: 4 30 7 30 29

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - R1
     - The three copies of a triplicated register share clock, reset, enable
       and voted input, so synthesis may merge them into one flop and the
       voter into a wire, while every RTL-level check still passes.
     - high
     - Every copy register carries keep and dont_touch attributes and the
       hardened modules keep their hierarchy, so each copy also keeps its own
       next-state gates.
     - ``make synth`` counts the flops of every mt_dice_bit and mt_tmr_reg
       instance in the synthesized netlist of the whole block against the
       elaborated RTL and fails unless there are three per RTL bit. With the
       payload buffer, its triplicated pointers, copy of P and write row,
       the aligner's triplicated valid bits and the I2C target's filter
       seed and the topology bits of the conv and dense groups in the
       block, the synthesized netlist of commit 176308d holds 5,979
       mt_dice_bit and 182 mt_tmr_reg instances, 25,587 flops, all found.
       ``make pnr`` counts them again on the routed netlist of
       every unit, which is flat, by the instance path in each flop's name.
       The routed units of that commit hold the same instances and flops,
       three per RTL bit in every one. ``make upsets`` injects into the RTL
       copies, not into a netlist.
   * - R2
     - One flip in the reset synchronizer's last flop resets every copy of
       every protected register at once.
     - high
     - Three independent two-flop chains with a majority vote on their
       outputs.
     - tb_mt_reset_sync (a forced flip of any chain never asserts the core
       reset)
   * - R3
     - A locked link that goes dead with all-zero words, at a crossing whose
       expected tag is 0, leaves zero cells with no flag until LOSS_N
       failures have dropped the lock.
     - high
     - A locked link whose header fails on a crossing delivers zero cells and
       sets the link error flag on that crossing, whether or not it is still
       locked.
     - tb_aligner (dead link flagged from its first bad crossing),
       top_link_loss
   * - R4
     - A relock made the relocking strobe's cycle phase 0 and started a token
       one cycle after the old one, so two tokens travelled one cycle apart.
     - high
     - The locking or relocking strobe starts no token. The next token starts
       13 cycles later, and after an early strobe (phase 7 to 12) the next
       crossing number is two more than the last.
     - tb_mt_time_base (late and early relock), top_relock
   * - R5
     - Whether offset 0 selects the current or the previous deserializer word
       was open. Taking the previous word adds a slot to the latency.
     - medium
     - The port contract says crossing n's word always ends in the
       deserializer word of strobe n, and offset 0 selects that word whole.
       L is 64.
     - tb_aligner (all 32 offsets), top_encoder_long (latency measured)
   * - R6
     - An upset in a register between the selector's compare and the
       buffer's row writes sets a bit of a record's cell count (or of its
       map before the count is taken). The record is appended up to 405
       bits longer than the crossing's own, and when the buffer is nearly
       full it takes the room of a later record, which is then cut.
     - high
     - The count and the map travel in two separate chains from the compare
       on. The record's count is the map's population count and its length
       is the count chain's, and the buffer takes the smaller of the count,
       the cells that the length gives and 48, against its free space. The
       count written into the stream is the cut itself, so it matches the
       appended length.
     - tb_mt_threshold_sel (ten single upsets in the map, count, packed map,
       record and length registers, every spoiled record no longer than the
       crossing's), tb_mt_payload_buffer at three sizes (records with one
       bit of the count or length flipped, against the stream model),
       top_record_length_upset
   * - R7
     - An upset in the payload buffer's write row, an unvoted copy of the
       write pointer stepped once a row write, sends the rest of record n-1's
       rows onto other RAM rows. Rows of older records still queued are
       overwritten, and frames up to BUF_DEPTH crossings later carry wrong
       bits of records that the upset never touched.
     - high
     - The write row is a triplicated register of its own (u_write_row),
       loaded from the voted append pointer and stepped from its own vote. A
       second copy that only stops the writes on a mismatch was not enough,
       because a flip before the first write still loses the end of record
       n-2 that shares that row. The first row is also a select of the tail
       row and record n-1 at append_off rather than an OR.
     - tb_mt_payload_buffer at three sizes (one bit of one write row copy
       flipped in each write slot of every third token, 480 tokens with
       older records queued, every record but the one being appended
       compared whole against the stream model; the single unvoted copy
       fails it with 33 wrong frames at the defaults, the two-copy check with
       10), the a_write_row_follows_append and a_write_row_upset_reported
       assertions
   * - R8
     - An upset clears a bit of a record's cell count, or flips a bit of its
       map, between the selector's compare and the buffer's cut. The record
       leaves shortened, or with its map and codes out of pair, and without
       a flag, so the back end takes it as a plausible record of the
       crossing.
     - high
     - The selector writes the map's population count into the record and
       the count chain's count as its length. The buffer cuts a record whose
       count and length disagree to the smaller of the two, with the same
       cut as for its free space, which keeps that many map bits from the
       lowest address up and the codes below them. It sets the record's own
       truncation flag and the flag of its frame. A flip in the map bits of
       the selector's record register after the count is taken is still not
       seen.
     - top_record_count_map_flag, tb_mt_threshold_sel (each of the ten
       upsets leaves the count and the length apart, and a record whose two
       agree must be the crossing's own), tb_mt_payload_buffer at three
       sizes (every flipped count or length flagged in the record and the
       frame, the map cut to match), the assertions a_disagreement_shows,
       a_agreeing_count_is_map, a_disagreement_flagged and
       a_unflagged_count_is_map, the planted bug count_map_unflagged
