// Hardened-cell checkers on a sample of the configuration bank

// First and last cell of every active group
bind mt_cfg_copy mt_dice_bit_checker #(
    .RESET_VALUE(RESET_VALUE[0])
) u_first_cell_checker (
    .clk     (clk),
    .rst_n   (rst_n),
    .we      (g_bit[0].u_bit.we),
    .d       (g_bit[0].u_bit.d),
    .q       (g_bit[0].u_bit.q),
    .mismatch(g_bit[0].u_bit.mismatch),
    .copy_a  (g_bit[0].u_bit.copy_a_reg),
    .copy_b  (g_bit[0].u_bit.copy_b_reg),
    .copy_c  (g_bit[0].u_bit.copy_c_reg)
);

bind mt_cfg_copy mt_dice_bit_checker #(
    .RESET_VALUE(RESET_VALUE[WIDTH-1])
) u_last_cell_checker (
    .clk     (clk),
    .rst_n   (rst_n),
    .we      (g_bit[WIDTH-1].u_bit.we),
    .d       (g_bit[WIDTH-1].u_bit.d),
    .q       (g_bit[WIDTH-1].u_bit.q),
    .mismatch(g_bit[WIDTH-1].u_bit.mismatch),
    .copy_a  (g_bit[WIDTH-1].u_bit.copy_a_reg),
    .copy_b  (g_bit[WIDTH-1].u_bit.copy_b_reg),
    .copy_c  (g_bit[WIDTH-1].u_bit.copy_c_reg)
);

// Bit 0 of byte 0 of every shadow array, which each array holds
bind mt_cfg_array mt_dice_bit_checker #(
    .RESET_VALUE(RESET_VALUE[0])
) u_first_cell_checker (
    .clk     (clk),
    .rst_n   (rst_n),
    .we      (g_byte[0].g_used.g_bit[0].g_cell.u_bit.we),
    .d       (g_byte[0].g_used.g_bit[0].g_cell.u_bit.d),
    .q       (g_byte[0].g_used.g_bit[0].g_cell.u_bit.q),
    .mismatch(g_byte[0].g_used.g_bit[0].g_cell.u_bit.mismatch),
    .copy_a  (g_byte[0].g_used.g_bit[0].g_cell.u_bit.copy_a_reg),
    .copy_b  (g_byte[0].g_used.g_bit[0].g_cell.u_bit.copy_b_reg),
    .copy_c  (g_byte[0].g_used.g_bit[0].g_cell.u_bit.copy_c_reg)
);
