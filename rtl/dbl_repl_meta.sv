// =============================================================================
// dbl_repl_meta.sv
// Metadata banks and clear after reset
// =============================================================================

module dbl_repl_meta
  import dbl_pkg::*;
(
  input  logic                         i_clk,
  input  logic                         i_rst_n,

  // Word write and read, one of each a cycle
  input  logic                         i_write,
  input  fptr_t                        i_write_fptr,
  input  meta_word_t                   i_write_word,
  input  logic                         i_read,
  input  fptr_t                        i_read_fptr,
  output meta_word_t [META_BANKS-1:0]  o_read_word,

  // Clear
  output logic                         o_clear_active,
  output logic                         o_clear_done
);

  localparam meta_row_t CLEAR_LAST_ROW = META_ROW_W'(META_ROWS - 1);

  // ---------------------------------------------------------------------------
  // Clear sequence
  // ---------------------------------------------------------------------------

  logic                        clear_active_r;
  logic                        clear_active_nxt;
  logic                        clear_done_r;
  logic                        clear_done_nxt;
  meta_row_t                   clear_row_r;
  meta_row_t                   clear_row_nxt;

  always_comb begin
    clear_active_nxt = clear_active_r;
    clear_done_nxt   = clear_done_r;
    clear_row_nxt    = clear_row_r;
    if (clear_active_r) begin
      clear_row_nxt = clear_row_r + 1'b1;
      if (clear_row_r == CLEAR_LAST_ROW) begin
        clear_active_nxt = 1'b0;
        clear_done_nxt   = 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      clear_active_r <= 1'b1;
      clear_done_r   <= 1'b0;
      clear_row_r    <= '0;
    end else begin
      clear_active_r <= clear_active_nxt;
      clear_done_r   <= clear_done_nxt;
      clear_row_r    <= clear_row_nxt;
    end
  end

  assign o_clear_active = clear_active_r;
  assign o_clear_done   = clear_done_r;

  // ---------------------------------------------------------------------------
  // Bank ports
  // ---------------------------------------------------------------------------

  logic       [META_BANKS-1:0] bank_wr_en;
  meta_row_t                   bank_wr_addr;
  meta_word_t                  bank_wr_data;
  logic       [META_BANKS-1:0] bank_rd_en;
  meta_row_t                   bank_rd_addr;

  // Each bank reads and writes in the same cycle. A word holds four entries,
  // so every write puts back the whole word the command read, and the issue
  // logic holds back a read of the word being written in that cycle.
  always_comb begin
    bank_wr_addr = meta_row(i_write_fptr);
    bank_wr_data = i_write_word;
    bank_rd_addr = meta_row(i_read_fptr);
    for (int b = 0; b < META_BANKS; b++) begin
      bank_wr_en[b] = i_write && (meta_bank(i_write_fptr) == meta_bank_t'(b));
      bank_rd_en[b] = i_read && (meta_bank(i_read_fptr) == meta_bank_t'(b));
    end

    if (clear_active_r) begin
      bank_wr_en   = '1;
      bank_wr_addr = clear_row_r;
      bank_wr_data = '0;
    end

    // Keep the banks idle in reset, where the control state is still random
    if (!i_rst_n) begin
      bank_wr_en = '0;
      bank_rd_en = '0;
    end
  end

  for (genvar b = 0; b < META_BANKS; b++) begin : g_bank
    dbl_ram_2p #(
        .DEPTH(META_ROWS),
        .WIDTH($bits(meta_word_t))
    ) u_ram (
        .i_clk    (i_clk),
        .i_rst_n  (i_rst_n),
        .i_wr_en  (bank_wr_en[b]),
        .i_wr_addr(bank_wr_addr),
        .i_wr_data(bank_wr_data),
        .i_rd_en  (bank_rd_en[b]),
        .i_rd_addr(bank_rd_addr),
        .o_rd_data(o_read_word[b])
    );
  end

endmodule
