// =============================================================================
// dbl_data_rsp.sv
// Response buffer and upstream response port
// =============================================================================

module dbl_data_rsp
  import dbl_pkg::*;
#(
    parameter  int unsigned STAGE_DEPTH = 4,
    localparam int unsigned STAGE_CNT_W = $clog2(STAGE_DEPTH + 1)
) (
    input logic i_clk,
    input logic i_rst_n,

    // Command results
    input  logic                      i_cmd_valid,
    input  id_t                       i_cmd_id,
    input  status_e                   i_cmd_status,
    input  slot_t                     i_cmd_slot,
    input  logic                      i_cmd_two,
    input  beat_t   [ LINE_BEATS-1:0] i_cmd_data,
    output logic    [STAGE_CNT_W-1:0] o_cmd_count,
    output rsp_cnt_t                  o_cmd_placed,

    // Forwarded memory responses
    input logic                     i_fwd_valid,
    input id_t                      i_fwd_id,
    input status_e                  i_fwd_status,
    input slot_t                    i_fwd_slot,
    input beat_t   [LINE_BEATS-1:0] i_fwd_data,

    // Slots of internal operations, never answered on the port
    input logic [POOL_SLOTS-1:0] i_slot_internal,

    // Upstream response channel
    output logic    o_rsp_valid,
    input  logic    i_rsp_ready,
    output id_t     o_rsp_id,
    output status_e o_rsp_status,
    output beat_t   o_rsp_data,
    output logic    o_rsp_last,

    // Response completion
    output logic      o_rsp_done_valid,
    output rsp_done_t o_rsp_done
);

  // ---------------------------------------------------------------------------
  // Response record
  // ---------------------------------------------------------------------------

  typedef struct packed {
    id_t                    id;
    status_e                status;
    slot_t                  slot;
    logic                   two;
    beat_t [LINE_BEATS-1:0] data;
  } rec_t;

  localparam int unsigned REC_W = $bits(rec_t);
  localparam int unsigned BUF_AW = $clog2(RSP_ROOM);
  localparam int unsigned PF_DEPTH = 2;
  localparam int unsigned PF_CNT_W = $clog2(PF_DEPTH + 1);

  typedef logic [POOL_SLOTS-1:0] slot_vec_t;

  rec_t cmd_rec;
  rec_t fwd_rec;
  rec_t stage_head;
  rec_t buf_wdata;
  rec_t buf_rdata;
  rec_t pf_head;
  rec_t load_rec;

  assign cmd_rec = '{
          id: i_cmd_id,
          status: i_cmd_status,
          slot: i_cmd_slot,
          two: i_cmd_two,
          data: i_cmd_data
      };

  assign fwd_rec = '{
          id: i_fwd_id,
          status: i_fwd_status,
          slot: i_fwd_slot,
          two: 1'b1,
          data: i_fwd_data
      };

  // ---------------------------------------------------------------------------
  // Internal operations
  // ---------------------------------------------------------------------------

  // A record of an internal slot is dropped before the buffer, because the
  // operation reserved no response room. Its completion waits in drop_r for a
  // cycle without a port completion.
  logic cmd_valid;
  logic fwd_valid;
  logic cmd_drop;
  logic fwd_drop;

  assign cmd_drop  = i_cmd_valid && i_slot_internal[i_cmd_slot];
  assign fwd_drop  = i_fwd_valid && i_slot_internal[i_fwd_slot];
  assign cmd_valid = i_cmd_valid && !cmd_drop;
  assign fwd_valid = i_fwd_valid && !fwd_drop;

  // ---------------------------------------------------------------------------
  // Producer staging
  // ---------------------------------------------------------------------------

  // Forwarded records are registered and placed first. A command result that
  // cannot be placed in its own cycle waits in a small staging FIFO whose
  // occupancy throttles command issue.
  logic fwd_valid_r;
  rec_t fwd_rec_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fwd_valid_r <= 1'b0;
    end else begin
      fwd_valid_r <= fwd_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (fwd_valid) begin
      fwd_rec_r <= fwd_rec;
    end
  end

  logic                   stage_push;
  logic                   stage_pop;
  logic                   stage_full;
  logic                   stage_empty;
  logic [STAGE_CNT_W-1:0] stage_count;
  logic                   cmd_placed;

  assign stage_push = cmd_valid && !cmd_placed;
  assign stage_pop  = !fwd_valid_r && !stage_empty;

  dbl_fifo #(
      .WIDTH(REC_W),
      .DEPTH(STAGE_DEPTH)
  ) u_stage (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (stage_push),
      .i_data (cmd_rec),
      .o_full (stage_full),
      .i_pop  (stage_pop),
      .o_data (stage_head),
      .o_empty(stage_empty),
      .o_count(stage_count)
  );

  assign o_cmd_count = stage_count;

  // ---------------------------------------------------------------------------
  // Placement
  // ---------------------------------------------------------------------------

  // One record is placed a cycle, oldest first: the forwarded register, the
  // staging head, then the command result of this cycle. It is loaded into
  // the output register when that is free, else written to the prefetch FIFO.
  // The buffer RAM takes it only while the RAM holds records or the prefetch
  // FIFO is full, so a hit behind one busy response waits for that response
  // and not for a RAM round trip as well.
  logic              place_valid;
  logic              ram_empty;
  logic              to_out;
  logic              to_prefetch;
  logic              rd_pending_r;
  logic              pf_full;
  logic              pf_empty;
  logic              out_free;
  logic [ROOM_W-1:0] buf_count_r;

  assign place_valid = fwd_valid_r || !stage_empty || cmd_valid;
  assign load_rec    = fwd_valid_r ? fwd_rec_r : (!stage_empty ? stage_head : cmd_rec);
  assign cmd_placed  = !fwd_valid_r && stage_empty;
  assign ram_empty   = (buf_count_r == '0) && !rd_pending_r;
  assign to_out      = place_valid && out_free && pf_empty && ram_empty;
  assign to_prefetch = place_valid && !to_out && ram_empty && !pf_full;

  // Placed answers
  //
  // Command records are placed in command order, so this count tells a read
  // answered from memory when the answers ahead of it are in the buffer.
  // Dropped internal records are not counted.
  rsp_cnt_t cmd_placed_r;
  logic     cmd_place;

  assign cmd_place = stage_pop || (cmd_valid && cmd_placed);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cmd_placed_r <= '0;
    end else if (cmd_place) begin
      cmd_placed_r <= cmd_placed_r + 1'b1;
    end
  end

  assign o_cmd_placed = cmd_placed_r;

  // ---------------------------------------------------------------------------
  // Buffer RAM
  // ---------------------------------------------------------------------------

  logic              buf_wr;
  logic              buf_rd;
  logic [BUF_AW-1:0] wr_ptr_r;
  logic [BUF_AW-1:0] rd_ptr_r;

  // The pointers hold random values until the first reset edge, so the RAM
  // is not enabled during reset.
  assign buf_wr    = i_rst_n && place_valid && !to_out && !to_prefetch;
  assign buf_wdata = load_rec;

  dbl_ram_2p #(
      .DEPTH(RSP_ROOM),
      .WIDTH(REC_W)
  ) u_buf (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_wr_en  (buf_wr),
      .i_wr_addr(wr_ptr_r),
      .i_wr_data(buf_wdata),
      .i_rd_en  (buf_rd),
      .i_rd_addr(rd_ptr_r),
      .o_rd_data(buf_rdata)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_ptr_r     <= '0;
      rd_ptr_r     <= '0;
      buf_count_r  <= '0;
      rd_pending_r <= 1'b0;
    end else begin
      if (buf_wr) begin
        wr_ptr_r <= (wr_ptr_r == BUF_AW'(RSP_ROOM - 1)) ? '0 : wr_ptr_r + 1'b1;
      end
      if (buf_rd) begin
        rd_ptr_r <= (rd_ptr_r == BUF_AW'(RSP_ROOM - 1)) ? '0 : rd_ptr_r + 1'b1;
      end
      buf_count_r  <= buf_count_r + ROOM_W'(buf_wr) - ROOM_W'(buf_rd);
      rd_pending_r <= buf_rd;
    end
  end

  // ---------------------------------------------------------------------------
  // Prefetch
  // ---------------------------------------------------------------------------

  // The RAM answers a cycle late, so a read is issued only when the prefetch
  // FIFO will have room for it, counting the read already in flight.
  logic                pf_push;
  logic                pf_pop;
  logic [PF_CNT_W-1:0] pf_count;
  logic [  PF_CNT_W:0] pf_claimed;
  rec_t                pf_data;

  assign pf_claimed = (PF_CNT_W + 1)'(pf_count) + (PF_CNT_W + 1)'(rd_pending_r);
  assign buf_rd     = i_rst_n && (buf_count_r != '0)
                   && ((pf_claimed < (PF_CNT_W + 1)'(PF_DEPTH))
                   ||  ((pf_claimed == (PF_CNT_W + 1)'(PF_DEPTH)) && pf_pop));
  assign pf_push = rd_pending_r || to_prefetch;
  assign pf_data = rd_pending_r ? buf_rdata : load_rec;

  dbl_fifo #(
      .WIDTH(REC_W),
      .DEPTH(PF_DEPTH)
  ) u_prefetch (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (pf_push),
      .i_data (pf_data),
      .o_full (pf_full),
      .i_pop  (pf_pop),
      .o_data (pf_head),
      .o_empty(pf_empty),
      .o_count(pf_count)
  );

  // ---------------------------------------------------------------------------
  // Output register
  // ---------------------------------------------------------------------------

  logic    out_valid_r;
  id_t     out_id_r;
  status_e out_status_r;
  slot_t   out_slot_r;
  logic    out_two_r;
  logic    out_last_r;
  beat_t   out_data_r;
  beat_t   out_next_r;
  logic    out_take;
  logic    out_load;
  rec_t    out_rec;

  assign out_take = out_valid_r && i_rsp_ready;
  assign out_free = !out_valid_r || (i_rsp_ready && out_last_r);
  assign pf_pop   = out_free && !pf_empty;
  assign out_load = pf_pop || to_out;
  assign out_rec  = pf_empty ? load_rec : pf_head;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      out_valid_r <= 1'b0;
      out_last_r  <= 1'b0;
    end else if (out_load) begin
      out_valid_r <= 1'b1;
      out_last_r  <= !out_rec.two;
    end else if (out_take) begin
      out_valid_r <= !out_last_r;
      out_last_r  <= 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (out_load) begin
      out_id_r     <= out_rec.id;
      out_status_r <= out_rec.status;
      out_slot_r   <= out_rec.slot;
      out_two_r    <= out_rec.two;
      out_data_r   <= out_rec.data[0];
      out_next_r   <= out_rec.data[1];
    end else if (out_take) begin
      out_data_r <= out_next_r;
    end
  end

  assign o_rsp_valid  = out_valid_r;
  assign o_rsp_id     = out_id_r;
  assign o_rsp_status = out_status_r;
  assign o_rsp_data   = out_data_r;
  assign o_rsp_last   = out_last_r;

  // ---------------------------------------------------------------------------
  // Completion
  // ---------------------------------------------------------------------------

  logic      done_valid_r;
  rsp_done_t done_r;
  slot_vec_t drop_r;
  logic      port_done;
  logic      drop_report;
  slot_t     drop_slot;
  slot_vec_t drop_new;

  assign port_done   = out_take && out_last_r;
  assign drop_report = !port_done && (drop_r != '0);

  always_comb begin
    drop_slot = '0;
    for (int s = POOL_SLOTS - 1; s >= 0; s--) begin
      if (drop_r[s]) drop_slot = slot_t'(s);
    end
    drop_new = '0;
    if (cmd_drop) drop_new[i_cmd_slot] = 1'b1;
    if (fwd_drop) drop_new[i_fwd_slot] = 1'b1;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      done_valid_r <= 1'b0;
      drop_r       <= '0;
    end else begin
      done_valid_r <= port_done || drop_report;
      drop_r       <= (drop_r & ~(drop_report ? slot_vec_t'(1) << drop_slot : '0)) | drop_new;
    end
  end

  always_ff @(posedge i_clk) begin
    if (port_done) begin
      done_r.slot  <= out_slot_r;
      done_r.beats <= out_two_r ? 2'd2 : 2'd1;
    end else if (drop_report) begin
      done_r.slot  <= drop_slot;
      done_r.beats <= 2'd0;
    end
  end

  assign o_rsp_done_valid = done_valid_r;
  assign o_rsp_done       = done_r;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  a_rsp_hold :
  assert property (
    @(posedge i_clk) disable iff (!i_rst_n)
    o_rsp_valid && !i_rsp_ready |=> o_rsp_valid && $stable(
      o_rsp_id
  ) && $stable(
      o_rsp_status
  ) && $stable(
      o_rsp_data
  ) && $stable(
      o_rsp_last
  ));

  a_rsp_consecutive :
  assert property (
    @(posedge i_clk) disable iff (!i_rst_n)
    o_rsp_valid && i_rsp_ready && !o_rsp_last |=> o_rsp_valid && o_rsp_last
  );

  a_drop_unique :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (drop_r & drop_new) == '0);

  a_drop_one :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(cmd_drop && fwd_drop));

  a_stage_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(stage_push && stage_full));

  a_buf_overflow :
  assert property (
    @(posedge i_clk) disable iff (!i_rst_n)
    !(buf_wr && !buf_rd && (buf_count_r == ROOM_W'(RSP_ROOM)))
  );

  a_buf_underflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(buf_rd && (buf_count_r == '0)));

  a_prefetch_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(pf_push && pf_full));

  a_prefetch_one_writer :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(rd_pending_r && to_prefetch));

  a_place_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) place_valid |-> $onehot(
      {to_out, to_prefetch, buf_wr}
  ));
`endif

endmodule
