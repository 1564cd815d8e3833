// =============================================================================
// dbl_data_probe.sv
// Hit read phases inside the data store
// =============================================================================

module dbl_data_probe
  import dbl_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n
);

  localparam int unsigned SEGMENTS = 4;
  localparam int unsigned CAUSES = 8;
  localparam int unsigned REPORT_EVERY = 4000;

  longint dec_at   [POOL_SLOTS];
  longint acc_at   [POOL_SLOTS];
  longint issue_at [POOL_SLOTS];
  bit     open_read[POOL_SLOTS];
  longint hist     [SEGMENTS][64];
  longint cause    [CAUSES];
  longint cycle;

  string SEGMENT_NAME[SEGMENTS] = '{"port_wait", "queue_wait", "issue_to_beat", "records_ahead"};
  longint port_busy;
  longint fwd_records;
  longint cmd_records;
  string CAUSE_NAME[CAUSES] = '{
      "dec_rep_first", "dec_trk_first", "dec_q_full", "head_bank_fill", "head_bank_s2wr",
      "head_s1_same", "head_rsp_room", "head_other_kind"
  };

  function automatic void add(int segment, longint value);
    hist[segment][(value > 63) ? 63 : value]++;
  endfunction

  function automatic void show();
    string s;
    for (int g = 0; g < SEGMENTS; g++) begin
      s = "";
      for (int v = 0; v < 64; v++) if (hist[g][v] != 0) s = {s, $sformatf(" %0d:%0d", v, hist[g][v])};
      $display("PROBE %0d %s%s", cycle, SEGMENT_NAME[g], s);
    end
    s = "";
    for (int c = 0; c < CAUSES; c++) s = {s, $sformatf(" %s=%0d", CAUSE_NAME[c], cause[c])};
    $display("PROBE %0d causes%s", cycle, s);
    $display("PROBE %0d port_busy %0d forwarded_records %0d command_records %0d", cycle, port_busy,
             fwd_records, cmd_records);
    port_busy   = 0;
    fwd_records = 0;
    cmd_records = 0;
    for (int g = 0; g < SEGMENTS; g++) for (int v = 0; v < 64; v++) hist[g][v] = 0;
    for (int c = 0; c < CAUSES; c++) cause[c] = 0;
  endfunction

  bit enabled;

  initial enabled = $test$plusargs("DATA_PROBE");

  initial begin
    port_busy   = 0;
    fwd_records = 0;
    cmd_records = 0;
  end

  always @(posedge i_clk) begin
    if (!enabled) begin
    end else if (!i_rst_n) begin
      cycle = 0;
      foreach (open_read[s]) open_read[s] = 0;
    end else begin
      cycle++;

      // Decision port
      if (dbl_tb.u_dut.u_data.i_dec_valid && (dbl_tb.u_dut.u_data.i_dec_cmd.kind == DC_READ)) begin
        if (!open_read[dbl_tb.u_dut.u_data.i_dec_cmd.slot]) begin
          open_read[dbl_tb.u_dut.u_data.i_dec_cmd.slot] = 1;
          dec_at[dbl_tb.u_dut.u_data.i_dec_cmd.slot] = cycle;
          acc_at[dbl_tb.u_dut.u_data.i_dec_cmd.slot] = -1;
          issue_at[dbl_tb.u_dut.u_data.i_dec_cmd.slot] = -1;
        end
        if (dbl_tb.u_dut.u_data.o_dec_ready) acc_at[dbl_tb.u_dut.u_data.i_dec_cmd.slot] = cycle;
        else if (dbl_tb.u_dut.u_data.i_rep_valid) cause[0]++;
        else if (dbl_tb.u_dut.u_data.i_trk_valid) cause[1]++;
        else cause[2]++;
      end

      // Queue head
      if (dbl_tb.u_dut.u_data.head_valid && (dbl_tb.u_dut.u_data.head.kind == DC_READ) &&
          open_read[dbl_tb.u_dut.u_data.head.slot]) begin
        if (dbl_tb.u_dut.u_data.issue) issue_at[dbl_tb.u_dut.u_data.head.slot] = cycle;
        else if (dbl_tb.u_dut.u_data.fill_bank[dbl_tb.u_dut.u_data.head_bank]) cause[3]++;
        else if (dbl_tb.u_dut.u_data.s2_wr_bank[dbl_tb.u_dut.u_data.head_bank]) cause[4]++;
        else if (!dbl_tb.u_dut.u_data.bank_ok) cause[5]++;
        else cause[6]++;
      end else if (dbl_tb.u_dut.u_data.head_valid && !dbl_tb.u_dut.u_data.issue) begin
        cause[7]++;
      end

      // Port load
      if (dbl_tb.u_dut.u_data.o_rsp_valid) port_busy++;
      if (dbl_tb.u_dut.u_data.u_rsp.fwd_valid) fwd_records++;
      if (dbl_tb.u_dut.u_data.u_rsp.cmd_valid) cmd_records++;
      if (dbl_tb.u_dut.u_data.u_rsp.cmd_valid && (dbl_tb.u_dut.u_data.s2_cmd_r.kind == DC_READ)
          && open_read[dbl_tb.u_dut.u_data.s2_cmd_r.slot])
        add(3, dbl_tb.u_dut.u_data.u_rsp.buf_count_r + dbl_tb.u_dut.u_data.u_rsp.pf_count
            + dbl_tb.u_dut.u_data.u_rsp.stage_count + dbl_tb.u_dut.u_data.u_rsp.fwd_valid_r
            + dbl_tb.u_dut.u_data.u_rsp.out_valid_r);

      // First beat
      if (dbl_tb.u_dut.u_data.u_rsp.out_load && open_read[dbl_tb.u_dut.u_data.u_rsp.out_rec.slot]) begin
        slot_t s;
        s = dbl_tb.u_dut.u_data.u_rsp.out_rec.slot;
        open_read[s] = 0;
        if (acc_at[s] >= 0 && issue_at[s] >= 0) begin
          add(0, acc_at[s] - dec_at[s]);
          add(1, issue_at[s] - acc_at[s]);
          add(2, cycle + 1 - issue_at[s]);
        end
      end

      if (cycle % REPORT_EVERY == 0) show();
    end
  end

  final if (enabled) show();

endmodule
