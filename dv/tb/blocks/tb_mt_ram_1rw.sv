// Self-checking test of mt_ram_1rw: random reads and writes against a model, with a write and a
// read of the same row on consecutive edges and resets in mid-traffic, on the default 64x64 and on
// a 32x256 (8,192-bit) array, and of mt_ram_1rw_macro on a model of the SRAM macro at 128 and 100
// rows.
module tb_mt_ram_1rw;

  localparam int CYCLES = 6000;
  localparam int S_WIDTH = 64;
  localparam int S_DEPTH = 64;
  localparam int S_ADDR_W = $clog2(S_DEPTH);
  localparam int B_WIDTH = 32;
  localparam int B_DEPTH = 256;
  localparam int B_ADDR_W = $clog2(B_DEPTH);
  localparam int M_WIDTH = 64;
  localparam int M_DEPTH = 128;
  localparam int N_DEPTH = 100;
  localparam int M_ADDR_W = 7;
  localparam int RESETS = 12;
  localparam int RESET_SPACING = CYCLES / (RESETS + 1);

  logic                clk = 1'b0;
  logic                rst_n = 1'b0;
  int                  errors = 0;
  int                  write_then_read = 0;
  int                  idle_cycles = 0;
  int                  resets_done = 0;
  int                  reset_cycles_left = 0;
  int                  after_reset = 0;
  logic [M_ADDR_W-1:0] m_reset_addr = '0;
  logic [M_ADDR_W-1:0] m_taken_addr = '0;
  logic [B_ADDR_W-1:0] b_reset_addr = '0;
  logic [B_ADDR_W-1:0] b_taken_addr = '0;

  // Shared stimulus, folded onto each instance's rows
  logic                en = 1'b0;
  logic                we = 1'b0;
  logic [B_ADDR_W-1:0] addr = '0;
  logic [        63:0] wr_data = '0;
  logic [B_ADDR_W-1:0] last_addr = '0;
  logic                last_write = 1'b0;

  wire  [S_ADDR_W-1:0] s_addr;
  wire  [M_ADDR_W-1:0] m_addr;
  wire  [M_ADDR_W-1:0] n_addr;
  wire  [ S_WIDTH-1:0] s_rd_data;
  wire  [ B_WIDTH-1:0] b_rd_data;
  wire  [ M_WIDTH-1:0] m_rd_data;
  wire  [ M_WIDTH-1:0] n_rd_data;
  logic [ S_WIDTH-1:0] s_model               [S_DEPTH];
  logic [ B_WIDTH-1:0] b_model               [B_DEPTH];
  logic [ M_WIDTH-1:0] m_model               [M_DEPTH];
  logic [ M_WIDTH-1:0] n_model               [N_DEPTH];
  logic [ S_WIDTH-1:0] s_expect;
  logic [ B_WIDTH-1:0] b_expect;
  logic [ M_WIDTH-1:0] m_expect;
  logic [ M_WIDTH-1:0] n_expect;

  assign s_addr = S_ADDR_W'(addr % S_DEPTH);
  assign m_addr = M_ADDR_W'(addr % M_DEPTH);
  assign n_addr = M_ADDR_W'(addr % N_DEPTH);

  mt_ram_1rw dut_default (
      .clk(clk),
      .rst_n(rst_n),
      .s_en(en),
      .s_we(we),
      .s_addr(s_addr),
      .s_wr_data(wr_data),
      .m_rd_data(s_rd_data)
  );

  mt_ram_1rw #(
      .WIDTH(B_WIDTH),
      .DEPTH(B_DEPTH)
  ) dut_big (
      .clk(clk),
      .rst_n(rst_n),
      .s_en(en),
      .s_we(we),
      .s_addr(addr),
      .s_wr_data(wr_data[B_WIDTH-1:0]),
      .m_rd_data(b_rd_data)
  );

  mt_ram_1rw_macro #(
      .WIDTH(M_WIDTH),
      .DEPTH(M_DEPTH)
  ) dut_macro_max (
      .clk(clk),
      .rst_n(rst_n),
      .s_en(en),
      .s_we(we),
      .s_addr(m_addr),
      .s_wr_data(wr_data),
      .m_rd_data(m_rd_data)
  );

  mt_ram_1rw_macro #(
      .WIDTH(M_WIDTH),
      .DEPTH(N_DEPTH)
  ) dut_macro_part (
      .clk(clk),
      .rst_n(rst_n),
      .s_en(en),
      .s_we(we),
      .s_addr(n_addr),
      .s_wr_data(wr_data),
      .m_rd_data(n_rd_data)
  );

  always #5 clk = ~clk;

  // Model: nothing is read or written in reset, and the words stay. A port's output is compared
  // only once it has read, since before that it holds no defined word.
  bit read_seen = 1'b0;

  always @(posedge clk) begin
    if (rst_n && en) begin
      if (we) begin
        s_model[s_addr] <= wr_data;
        b_model[addr]   <= wr_data[B_WIDTH-1:0];
        m_model[m_addr] <= wr_data;
        n_model[n_addr] <= wr_data;
        m_taken_addr    <= m_addr;
        b_taken_addr    <= addr;
      end else begin
        read_seen <= 1'b1;
        s_expect  <= s_model[s_addr];
        b_expect  <= b_model[addr];
        m_expect  <= m_model[m_addr];
        n_expect  <= n_model[n_addr];
      end
    end
  end

  // A third of the reads take the row written on the edge before
  task automatic drive();
    last_write = en && we;
    last_addr  = addr;
    en         = ($urandom_range(0, 4) != 0);
    we         = ($urandom_range(0, 1) == 0);
    wr_data    = {$urandom(), $urandom()};
    if (last_write && !we && $urandom_range(0, 2) == 0) begin
      addr = last_addr;
    end else begin
      addr = B_ADDR_W'($urandom());
    end
    if (last_write && en && !we && addr == last_addr) write_then_read++;
    if (!en) idle_cycles++;
  endtask

  // Reset in mid-traffic
  // In the last cycle of reset the port writes the row it last wrote before reset. In the first
  // cycle after reset it reads that row, which must still hold its word from before reset.
  task automatic drive_reset(input int index);
    if (reset_cycles_left == 0 && index % RESET_SPACING == RESET_SPACING - 1 &&
        resets_done < RESETS) begin
      rst_n = 1'b0;
      reset_cycles_left = 2 + $urandom_range(0, 4);
      resets_done++;
    end else if (reset_cycles_left > 1) begin
      reset_cycles_left--;
      if (reset_cycles_left == 1) begin
        en = 1'b1;
        we = 1'b1;
        addr = b_taken_addr;
        b_reset_addr = b_taken_addr;
      end
    end else if (reset_cycles_left == 1) begin
      reset_cycles_left = 0;
      rst_n = 1'b1;
      after_reset++;
      en   = 1'b1;
      we   = 1'b0;
      addr = b_reset_addr;
    end
  endtask

  task automatic fail(input string msg);
    errors++;
    $error("tb_mt_ram_1rw: %s (t=%0t)", msg, $time);
  endtask

  initial begin
    // Power-up: traffic while in reset is taken nowhere
    repeat (4) begin
      @(negedge clk);
      drive();
    end
    @(negedge clk);
    rst_n = 1'b1;
    en = 1'b0;

    // Fill every memory so that each later read has a known word
    for (int a = 0; a < B_DEPTH; a++) begin
      @(negedge clk);
      en = 1'b1;
      we = 1'b1;
      addr = B_ADDR_W'(a);
      wr_data = {$urandom(), $urandom()};
    end
    for (int i = 0; i < CYCLES; i++) begin
      @(negedge clk);
      if (read_seen && s_rd_data !== s_expect)
        fail($sformatf("64x64: read %h, expected %h", s_rd_data, s_expect));
      if (read_seen && b_rd_data !== b_expect)
        fail($sformatf("32x256: read %h, expected %h", b_rd_data, b_expect));
      if (read_seen && m_rd_data !== m_expect)
        fail($sformatf("macro 64x128: read %h, expected %h", m_rd_data, m_expect));
      if (read_seen && n_rd_data !== n_expect)
        fail($sformatf("macro 64x100: read %h, expected %h", n_rd_data, n_expect));
      drive();
      drive_reset(i);
    end
    @(negedge clk);
    if (resets_done != RESETS || after_reset != RESETS) begin
      fail($sformatf(
           "%0d resets and %0d reads after reset, expected %0d", resets_done, after_reset, RESETS));
    end
    if (write_then_read < 100 || idle_cycles < 100) begin
      fail($sformatf("cases too rare: %0d write then read, %0d idle", write_then_read, idle_cycles
           ));
    end
    if (errors != 0) begin
      $fatal(1, "FAIL tb_mt_ram_1rw: %0d errors", errors);
    end
    $display("PASS tb_mt_ram_1rw");
    $finish;
  end

endmodule

bind mt_ram_1rw mt_ram_1rw_checker #(
    .WIDTH(WIDTH),
    .DEPTH(DEPTH)
) u_mt_ram_1rw_checker (
    .clk(clk),
    .rst_n(rst_n),
    .s_en(s_en),
    .s_we(s_we),
    .s_addr(s_addr),
    .s_wr_data(s_wr_data),
    .m_rd_data(m_rd_data)
);

bind mt_ram_1rw_macro mt_ram_1rw_checker #(
    .WIDTH(WIDTH),
    .DEPTH(DEPTH)
) u_mt_ram_1rw_macro_checker (
    .clk(clk),
    .rst_n(rst_n),
    .s_en(s_en),
    .s_we(s_we),
    .s_addr(s_addr),
    .s_wr_data(s_wr_data),
    .m_rd_data(m_rd_data)
);
