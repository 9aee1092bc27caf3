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
mt_cfg_rad_checker                   mt_cfg_rad (group copies at their positions)
mt_cfg_regs_checker                  mt_cfg_regs (write path)
mt_commit_ctrl_checker               mt_commit_ctrl (commit machine)
mt_i2c_target_checker                mt_i2c_target
mt_tmr_reg_checker                   every mt_tmr_reg
mt_sync_checker                      every mt_sync
mt_reset_sync_checker                mt_reset_sync
mt_dice_bit_checker                  a sample of mt_dice_bit cells, see below
mt_ram_1r1w_checker                  every mt_ram_1r1w (none is instantiated yet)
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

Two checkers were wrong when first bound at the top level, and were fixed:

* ``a_load`` of mt_tmr_reg and ``a_write`` of mt_dice_bit expected a load at
  the edge that releases reset, where ``disable iff`` already sees rst_n high
  but the register still takes its reset value. They now also need rst_n
  sampled high.
* ``a_async_assert`` and ``a_release_not_early`` of mt_reset_sync fired at
  the first edge because the testbench held rst_n low from time 0, which gives
  the asynchronous clear no edge in simulation. The testbench now drops rst_n
  just after time 0.

Deliberate test bugs
--------------------

To show that the bound assertions fire under top-level traffic, we plant a bug
in a copy of ``rtl/`` and run one top-level test against the copy. The test
must fail, with the named assertion among its errors. The bugs are listed in
``dv/tests/cases/planted_bugs.txt`` and never touch the design itself.
``make test-planted`` runs them in the team's simulator, as part of
``make test``, and ``dv/run_planted_bug.py --bug NAME --sim verilator`` runs
one in Verilator, which stops at the tenth failed assertion.

=================== ================================== ========= ====================
Bug                 Change                             Test      Assertion
=================== ================================== ========= ====================
token_before_lock   tokens start before the slot phase zero_sum  a_start_phase
                    locks (``tok_start = phase_zero``)           (token line)
commit_stays_armed  the commit machine stays armed     zero_sum  fire_disarms
                    after it fires                               (commit machine)
=================== ================================== ========= ====================

Verilator builds
----------------

``make test`` also runs ``encoder_long`` and the configuration unit's
testbench in Verilator, as ``top_encoder_long_verilator`` and
``tb_mt_cfg_rad_verilator`` in ``build/results.txt``. The generated C++ is
compiled with clang++, because g++ 12 ran out of memory on the configuration
bank. ``make verilator-all`` builds and runs every unit, block and aligner
testbench in Verilator, outside ``make test``.

The build of ``tb_mt_cfg_rad`` is by far the slowest step. Its testbench
compares every active group, and part of the shadow, with its own model in
every cycle, and Verilator turns that into a few functions of several
megabytes each, which take clang++ minutes apiece. The top-level build holds
the same bank and compiles in about two minutes.

Continuous integration
----------------------

``make lint`` runs Verilator and slang on every parameter set at once, one job
each, and keeps each log in ``build/lint_<tool>_<set>.log``. ``.ci/run`` starts
``make lint`` in the background, runs ``make test`` meanwhile, and then waits
for lint, so that a failure of either fails the run. ``make test`` runs
``JOBS`` tests at a time, half the number of cores by default, because each
simulation runs two threads.
