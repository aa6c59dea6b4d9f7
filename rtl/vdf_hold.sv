module vdf_hold
  import vdf_pkg::*;
(
    input  logic              i_clk,
    input  logic              i_rst_n,
    input  logic              i_flush_valid,
    input  tag_t              i_flush_tag,
    input  logic              i_valid,
    input  rnd_t              i_rnd,
    input  logic [HOLD_W-1:0] i_hold,
    output logic              o_valid,
    output rnd_t              o_rnd
);

  // slots by exit distance
  logic [HOLD_MAX-1:0] slot_valid_r;
  rnd_t                slot_rnd_r     [HOLD_MAX];

  // The flush compare reads a copy of each tag that is reset, because the compare of an empty slot
  // with the unloaded record tag leaves the valid unknown in a netlist started from X.
  tag_t                slot_tag_r     [HOLD_MAX];

  logic                arrive_flushed;

  assign arrive_flushed = flushed(i_flush_valid, i_flush_tag, i_rnd.tag);

  // slot advance
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      slot_valid_r <= '0;
    end else begin
      for (int k = 0; k < HOLD_MAX; k++) begin
        if (i_valid && !arrive_flushed && i_hold == HOLD_W'(k + 1)) begin
          slot_valid_r[k] <= 1'b1;
        end else if (k + 1 < HOLD_MAX) begin
          slot_valid_r[k] <= slot_valid_r[k+1] &&
              !flushed(i_flush_valid, i_flush_tag, slot_tag_r[k+1]);
        end else begin
          slot_valid_r[k] <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int k = 0; k < HOLD_MAX; k++) begin
      if (i_valid && i_hold == HOLD_W'(k + 1)) slot_rnd_r[k] <= i_rnd;
      else if (k + 1 < HOLD_MAX) slot_rnd_r[k] <= slot_rnd_r[k+1];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int k = 0; k < HOLD_MAX; k++) slot_tag_r[k] <= '0;
    end else begin
      for (int k = 0; k < HOLD_MAX; k++) begin
        if (i_valid && i_hold == HOLD_W'(k + 1)) slot_tag_r[k] <= i_rnd.tag;
        else if (k + 1 < HOLD_MAX) slot_tag_r[k] <= slot_tag_r[k+1];
      end
    end
  end

  // zero hold bypass
  // The record is zero while o_valid is low, so the round merge in vdf_top needs no select for it, which
  // would fan the late bypass condition out to every record bit a second time.
  assign o_valid = (i_valid && i_hold == HOLD_W'(0)) || slot_valid_r[0];
  assign o_rnd   = (i_valid && i_hold == HOLD_W'(0)) ? i_rnd : (slot_valid_r[0] ? slot_rnd_r[0] : '0);

`ifndef SYNTHESIS
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !o_valid |-> o_rnd == '0);

  for (genvar k = 0; k < HOLD_MAX; k++) begin : g_tag_copy
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        slot_valid_r[k] |-> slot_tag_r[k] == slot_rnd_r[k].tag);
  end

  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid |-> i_hold <= HOLD_W'(HOLD_MAX));

  // arrivals never meet waiting records
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_valid && i_hold == HOLD_W'(0) |-> !slot_valid_r[0]);

  for (genvar k = 0; k + 1 < HOLD_MAX; k++) begin : g_no_collision
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_valid && i_hold == HOLD_W'(k + 1) |-> !slot_valid_r[k+1]);
  end
`endif

endmodule
