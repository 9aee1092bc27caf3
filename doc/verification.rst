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
