// Self-checking test of mt_ram_1r1w: random reads and writes against a model, with many
// read-during-write collisions and resets in mid-traffic, on the default 64x64 and on a 32x256
// (8,192-bit) instance, and of mt_ram_macro on a model of the register-file macro at the payload
// buffer's 78 and 112 rows.
module tb_mt_ram_1r1w;

  localparam int CYCLES = 6000;
  localparam int S_WIDTH = 64;
  localparam int S_DEPTH = 64;
  localparam int S_ADDR_W = $clog2(S_DEPTH);
  localparam int B_WIDTH = 32;
  localparam int B_DEPTH = 256;
  localparam int B_ADDR_W = $clog2(B_DEPTH);
  localparam int M_WIDTH = 64;
  localparam int M_DEPTH = 112;
  localparam int N_DEPTH = 78;
  localparam int M_ADDR_W = 7;
  localparam int RESETS = 12;
  localparam int RESET_SPACING = CYCLES / (RESETS + 1);

  logic                clk = 1'b0;
  logic                rst_n = 1'b0;
  int                  errors = 0;
  int                  collisions = 0;
  int                  macro_same_cycle = 0;
  int                  macro_next_cycle = 0;
  int                  macro_idle = 0;
  int                  resets_done = 0;
  int                  reset_cycles_left = 0;
  int                  after_reset = 0;
  logic [S_ADDR_W-1:0] s_reset_addr = '0;
  logic [B_ADDR_W-1:0] b_reset_addr = '0;
  logic [M_ADDR_W-1:0] m_reset_addr = '0;
  logic [S_ADDR_W-1:0] s_taken_addr = '0;
  logic [B_ADDR_W-1:0] b_taken_addr = '0;
  logic [M_ADDR_W-1:0] m_taken_addr = '0;

  logic                s_wr_en = 1'b0;
  logic [S_ADDR_W-1:0] s_wr_addr = '0;
  logic [ S_WIDTH-1:0] s_wr_data = '0;
  logic                s_rd_en = 1'b0;
  logic [S_ADDR_W-1:0] s_rd_addr = '0;
  wire  [ S_WIDTH-1:0] s_rd_data;
  logic [ S_WIDTH-1:0] s_model               [S_DEPTH];
  logic [ S_WIDTH-1:0] s_expect;

  logic                b_wr_en = 1'b0;
  logic [B_ADDR_W-1:0] b_wr_addr = '0;
  logic [ B_WIDTH-1:0] b_wr_data = '0;
  logic                b_rd_en = 1'b0;
  logic [B_ADDR_W-1:0] b_rd_addr = '0;
  wire  [ B_WIDTH-1:0] b_rd_data;
  logic [ B_WIDTH-1:0] b_model               [B_DEPTH];
  logic [ B_WIDTH-1:0] b_expect;

  logic                m_wr_en = 1'b0;
  logic [M_ADDR_W-1:0] m_wr_addr = '0;
  logic [ M_WIDTH-1:0] m_wr_data = '0;
  logic                m_rd_en = 1'b0;
  logic [M_ADDR_W-1:0] m_rd_addr = '0;
  logic [M_ADDR_W-1:0] m_last_wr_addr = '0;
  logic                m_last_wr_en = 1'b0;
  wire  [ M_WIDTH-1:0] m_rd_data;
  logic [ M_WIDTH-1:0] m_model               [M_DEPTH];
  logic [ M_WIDTH-1:0] m_expect;

  wire  [M_ADDR_W-1:0] n_wr_addr;
  wire  [M_ADDR_W-1:0] n_rd_addr;
  wire  [ M_WIDTH-1:0] n_rd_data;
  logic [ M_WIDTH-1:0] n_model               [N_DEPTH];
  logic [ M_WIDTH-1:0] n_expect;

  mt_ram_1r1w dut_default (
      .clk(clk),
      .rst_n(rst_n),
      .s_wr_en(s_wr_en),
      .s_wr_addr(s_wr_addr),
      .s_wr_data(s_wr_data),
      .s_rd_en(s_rd_en),
      .s_rd_addr(s_rd_addr),
      .m_rd_data(s_rd_data)
  );

  mt_ram_1r1w #(
      .WIDTH(B_WIDTH),
      .DEPTH(B_DEPTH)
  ) dut_big (
      .clk(clk),
      .rst_n(rst_n),
      .s_wr_en(b_wr_en),
      .s_wr_addr(b_wr_addr),
      .s_wr_data(b_wr_data),
      .s_rd_en(b_rd_en),
      .s_rd_addr(b_rd_addr),
      .m_rd_data(b_rd_data)
  );

  // The 78-row copy sees the same traffic folded onto its rows
  assign n_wr_addr = M_ADDR_W'(m_wr_addr % N_DEPTH);
  assign n_rd_addr = M_ADDR_W'(m_rd_addr % N_DEPTH);

  mt_ram_macro #(
      .WIDTH(M_WIDTH),
      .DEPTH(M_DEPTH)
  ) dut_macro_max (
      .clk(clk),
      .rst_n(rst_n),
      .s_wr_en(m_wr_en),
      .s_wr_addr(m_wr_addr),
      .s_wr_data(m_wr_data),
      .s_rd_en(m_rd_en),
      .s_rd_addr(m_rd_addr),
      .m_rd_data(m_rd_data)
  );

  mt_ram_macro #(
      .WIDTH(M_WIDTH),
      .DEPTH(N_DEPTH)
  ) dut_macro_default (
      .clk(clk),
      .rst_n(rst_n),
      .s_wr_en(m_wr_en),
      .s_wr_addr(n_wr_addr),
      .s_wr_data(m_wr_data),
      .s_rd_en(m_rd_en),
      .s_rd_addr(n_rd_addr),
      .m_rd_data(n_rd_data)
  );

  always #5 clk = ~clk;

  // Model: read before write in the same edge, so a collision returns the old word. Nothing is
  // read or written in reset, and the words stay. A port's output is compared only once it has
  // read, since before that it holds no defined word.
  bit s_read_seen = 1'b0;
  bit b_read_seen = 1'b0;
  bit m_read_seen = 1'b0;

  always @(posedge clk) begin
    if (rst_n) begin
      if (s_rd_en) s_read_seen <= 1'b1;
      if (b_rd_en) b_read_seen <= 1'b1;
      if (m_rd_en) m_read_seen <= 1'b1;
      if (s_rd_en) s_expect <= s_model[s_rd_addr];
      if (s_wr_en) s_model[s_wr_addr] <= s_wr_data;
      if (s_wr_en) s_taken_addr <= s_wr_addr;
      if (b_wr_en) b_taken_addr <= b_wr_addr;
      if (m_wr_en) m_taken_addr <= m_wr_addr;
      if (b_rd_en) b_expect <= b_model[b_rd_addr];
      if (b_wr_en) b_model[b_wr_addr] <= b_wr_data;
      if (m_rd_en) m_expect <= m_model[m_rd_addr];
      if (m_wr_en) m_model[m_wr_addr] <= m_wr_data;
      if (m_rd_en) n_expect <= n_model[n_rd_addr];
      if (m_wr_en) n_model[n_wr_addr] <= m_wr_data;
    end
  end

  // Macro stimulus: a third of the reads hit the row written on the same edge, a third the row
  // written one edge before (the wrapper's held write), and the rest any row
  task automatic drive_macro();
    m_last_wr_en   = m_wr_en;
    m_last_wr_addr = m_wr_addr;
    m_wr_en        = ($urandom_range(0, 1) == 0);
    m_wr_addr      = M_ADDR_W'($urandom_range(0, M_DEPTH - 1));
    m_wr_data      = {$urandom(), $urandom()};
    m_rd_en        = ($urandom_range(0, 3) != 0);
    case ($urandom_range(
        0, 2
    ))
      0: m_rd_addr = m_wr_addr;
      1: m_rd_addr = m_last_wr_addr;
      default: m_rd_addr = M_ADDR_W'($urandom_range(0, M_DEPTH - 1));
    endcase
    if (m_rd_en && m_wr_en && m_rd_addr == m_wr_addr) macro_same_cycle++;
    if (m_rd_en && m_last_wr_en && m_rd_addr == m_last_wr_addr) macro_next_cycle++;
    if (!m_rd_en) macro_idle++;
  endtask

  task automatic drive_small_big();
    s_wr_en   = ($urandom_range(0, 1) == 0);
    s_wr_data = {$urandom(), $urandom()};
    s_rd_en   = ($urandom_range(0, 3) != 0);
    b_wr_en   = ($urandom_range(0, 1) == 0);
    b_wr_data = $urandom();
    b_rd_en   = ($urandom_range(0, 3) != 0);
    // A third of the cycles read the address being written (read-during-write).
    if ($urandom_range(0, 2) == 0) begin
      s_wr_addr = S_ADDR_W'($urandom());
      s_rd_addr = s_wr_addr;
      b_wr_addr = B_ADDR_W'($urandom());
      b_rd_addr = b_wr_addr;
      if (s_wr_en && s_rd_en) collisions++;
    end else begin
      s_wr_addr = S_ADDR_W'($urandom());
      s_rd_addr = S_ADDR_W'($urandom());
      b_wr_addr = B_ADDR_W'($urandom());
      b_rd_addr = B_ADDR_W'($urandom());
    end
  endtask

  // Reset in mid-traffic
  // In the last cycle of reset every port writes the row it last wrote before reset. In the first
  // cycle after reset every port writes again and reads that row, which must still hold its word
  // from before reset.
  task automatic drive_reset(input int index);
    if (reset_cycles_left == 0 && index % RESET_SPACING == RESET_SPACING - 1 &&
        resets_done < RESETS) begin
      rst_n = 1'b0;
      reset_cycles_left = 2 + $urandom_range(0, 4);
      resets_done++;
    end else if (reset_cycles_left > 1) begin
      reset_cycles_left--;
      if (reset_cycles_left == 1) begin
        s_wr_en = 1'b1;
        b_wr_en = 1'b1;
        m_wr_en = 1'b1;
        s_wr_addr = s_taken_addr;
        b_wr_addr = b_taken_addr;
        m_wr_addr = m_taken_addr;
        s_reset_addr = s_taken_addr;
        b_reset_addr = b_taken_addr;
        m_reset_addr = m_taken_addr;
      end
    end else if (reset_cycles_left == 1) begin
      reset_cycles_left = 0;
      rst_n = 1'b1;
      after_reset++;
      s_wr_en   = 1'b1;
      s_rd_en   = 1'b1;
      s_rd_addr = s_reset_addr;
      b_wr_en   = 1'b1;
      b_rd_en   = 1'b1;
      b_rd_addr = b_reset_addr;
      m_wr_en   = 1'b1;
      m_rd_en   = 1'b1;
      m_rd_addr = m_reset_addr;
    end
  endtask

  task automatic fail(input string msg);
    errors++;
    $error("tb_mt_ram_1r1w: %s (t=%0t)", msg, $time);
  endtask

  initial begin
    // Power-up: traffic on every port while in reset is taken nowhere
    repeat (4) begin
      @(negedge clk);
      drive_macro();
      drive_small_big();
    end
    @(negedge clk);
    rst_n   = 1'b1;
    s_rd_en = 1'b0;
    b_rd_en = 1'b0;
    m_rd_en = 1'b0;

    // Fill every memory so that each later read has a known word. The macro's
    // address stays inside its rows, because the first random read may reuse it.
    for (int a = 0; a < B_DEPTH; a++) begin
      @(negedge clk);
      s_wr_en   = (a < S_DEPTH);
      s_wr_addr = S_ADDR_W'(a);
      s_wr_data = {$urandom(), $urandom()};
      b_wr_en   = 1'b1;
      b_wr_addr = B_ADDR_W'(a);
      b_wr_data = $urandom();
      m_wr_en   = (a < M_DEPTH);
      m_wr_addr = M_ADDR_W'(a % M_DEPTH);
      m_wr_data = {$urandom(), $urandom()};
    end
    for (int i = 0; i < CYCLES; i++) begin
      @(negedge clk);
      if (s_read_seen && s_rd_data !== s_expect)
        fail($sformatf("64x64: read %h, expected %h", s_rd_data, s_expect));
      if (b_read_seen && b_rd_data !== b_expect)
        fail($sformatf("32x256: read %h, expected %h", b_rd_data, b_expect));
      if (m_read_seen && m_rd_data !== m_expect)
        fail($sformatf("macro 64x112: read %h, expected %h", m_rd_data, m_expect));
      if (m_read_seen && n_rd_data !== n_expect)
        fail($sformatf("macro 64x78: read %h, expected %h", n_rd_data, n_expect));
      drive_macro();
      drive_small_big();
      drive_reset(i);
    end
    @(negedge clk);
    if (collisions == 0) fail("no read-during-write was exercised");
    if (resets_done != RESETS || after_reset != RESETS) begin
      fail($sformatf(
           "%0d resets and %0d accesses after reset, expected %0d", resets_done, after_reset, RESETS
           ));
    end
    if (macro_same_cycle < 100 || macro_next_cycle < 100 || macro_idle < 100) begin
      fail($sformatf(
           "macro cases too rare: %0d same-edge, %0d next-edge, %0d idle",
           macro_same_cycle,
           macro_next_cycle,
           macro_idle
           ));
    end
    if (errors != 0) begin
      $fatal(1, "FAIL tb_mt_ram_1r1w: %0d errors", errors);
    end
    $display("PASS tb_mt_ram_1r1w");
    $finish;
  end

endmodule

bind mt_ram_macro mt_ram_1r1w_checker #(
    .WIDTH(WIDTH),
    .DEPTH(DEPTH)
) u_mt_ram_macro_checker (
    .clk(clk),
    .rst_n(rst_n),
    .s_wr_en(s_wr_en),
    .s_wr_addr(s_wr_addr),
    .s_wr_data(s_wr_data),
    .s_rd_en(s_rd_en),
    .s_rd_addr(s_rd_addr),
    .m_rd_data(m_rd_data)
);
