module lbn_host_state_chk
  import lbn_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic        link_up,
    input logic        link_reset,
    input logic [15:0] cfg_drain_time,

    input logic [NumHosts-1:0] host_link_up,
    input logic [NumHosts-1:0] host_hot_reset,
    input logic [NumHosts-1:0] host_far_link_up,
    input logic [NumHosts-1:0] host_far_hot_reset,

    input host_ctrl_t [NumHosts-1:0] hs_ctrl,
    input host_stat_t [NumHosts-1:0] hs_stat,
    input logic       [NumHosts-1:0] ing_hs_np_owed,
    input logic       [NumHosts-1:0] hs_ing_abandon,

    input logic      dfr_hs_ctrl_valid,
    input ctrl_msg_t dfr_hs_ctrl,
    input logic      hs_pk_ctrl_valid,
    input logic      pk_hs_ctrl_ready,
    input ctrl_msg_t hs_pk_ctrl,

    input logic [NumHosts-1:0]      rg_hs_quiesce_req,
    input logic [NumHosts-1:0][1:0] hs_rg_state
);

  // first edge skipped, flops still hold their random start values
  bit clk_armed_q = 1'b0;

  always @(posedge clk) clk_armed_q <= 1'b1;

  // ctrl handshake toward the packer
  a_ctrl_known :
  assert property (@(posedge clk) disable iff (!clk_armed_q || !rst_n) !$isunknown(
      {hs_pk_ctrl_valid, pk_hs_ctrl_ready, dfr_hs_ctrl_valid}
  ));
  a_ctrl_hold :
  assert property (@(posedge clk) disable iff (!clk_armed_q || !rst_n)
      hs_pk_ctrl_valid && !pk_hs_ctrl_ready && !link_reset |=>
      hs_pk_ctrl_valid && $stable(
      hs_pk_ctrl
  ));
  a_ctrl_type :
  assert property (@(posedge clk) disable iff (!clk_armed_q || !rst_n)
      hs_pk_ctrl_valid |-> (hs_pk_ctrl.payload.msg_type inside {CTRL_HOST_UP, CTRL_HOST_DOWN,
      CTRL_DOWN_ACK, CTRL_QUIESCE, CTRL_DRAINED, CTRL_STOPPED}) &&
      (hs_pk_ctrl.payload.rsvd == '0));
  a_epoch_only_in_ack :
  assert property (@(posedge clk) disable iff (!clk_armed_q || !rst_n)
      hs_pk_ctrl_valid && (hs_pk_ctrl.payload.msg_type != CTRL_DOWN_ACK) |->
      !hs_pk_ctrl.payload.epoch);
  a_ctrl_data_known :
  assert property (@(posedge clk) disable iff (!clk_armed_q || !rst_n) hs_pk_ctrl_valid |-> !$isunknown(
      hs_pk_ctrl
  ));
  a_host_up_needs_link :
  assert property (@(posedge clk) disable iff (!clk_armed_q || !rst_n) hs_pk_ctrl_valid && $rose(
      hs_pk_ctrl_valid
  ) && (hs_pk_ctrl.payload.msg_type == CTRL_HOST_UP) |-> $past(
      link_up
  ));
  m_rcv_known :
  assume property (@(posedge clk) disable iff (!rst_n) dfr_hs_ctrl_valid |-> !$isunknown(
      dfr_hs_ctrl
  ));

  for (genvar h = 0; h < NumHosts; h++) begin : g_host
    a_reinit_pulse :
    assert property (@(posedge clk) disable iff (!clk_armed_q || !rst_n) hs_ctrl[h].reinit |=> !hs_ctrl[h].reinit);
    a_far_lost_pulse :
    assert property (@(posedge clk) disable iff (!clk_armed_q || !rst_n)
        hs_ctrl[h].far_lost |=> !hs_ctrl[h].far_lost);
    a_local_down_pulse :
    assert property (@(posedge clk) disable iff (!clk_armed_q || !rst_n)
        hs_ctrl[h].local_down |=> !hs_ctrl[h].local_down);
    a_up_state :
    assert property (@(posedge clk) disable iff (!clk_armed_q || !rst_n)
        hs_ctrl[h].up == (hs_rg_state[h] inside {2'd1, 2'd2}));
    a_accept_needs_up :
    assert property (@(posedge clk) disable iff (!clk_armed_q || !rst_n) hs_ctrl[h].ing_accept |-> hs_ctrl[h].up);
    a_far_link_up :
    assert property (@(posedge clk) disable iff (!clk_armed_q || !rst_n) host_far_link_up[h] == hs_ctrl[h].up);
    a_hold_in_quiesce :
    assert property (@(posedge clk) disable iff (!clk_armed_q || !rst_n)
        (hs_ctrl[h].arb_hold != '0) |-> hs_ctrl[h].stop_req_credits &&
        (hs_rg_state[h] == 2'd2));
    a_up_without_far_reset :
    assert property (@(posedge clk) disable iff (!clk_armed_q || !rst_n) hs_ctrl[h].up |-> !host_far_hot_reset[h]);
    a_armed_in_down :
    assert property (@(posedge clk) disable iff (!clk_armed_q || !rst_n)
        hs_ctrl[h].up_armed |-> (hs_rg_state[h] == 2'd0));
    a_mute_while_down :
    assert property (@(posedge clk) disable iff (!clk_armed_q || !rst_n)
        hs_ctrl[h].credit_mute |-> !hs_ctrl[h].up);
    // a flagged DOWN_ACK never means that this host went down
    a_flagged_ack_not_local :
    assert property (@(posedge clk) disable iff (!clk_armed_q || !rst_n || link_reset)
        dfr_hs_ctrl_valid && (dfr_hs_ctrl.host == HostW'(h)) &&
        (dfr_hs_ctrl.payload.msg_type == CTRL_DOWN_ACK) && dfr_hs_ctrl.payload.flag |=>
        !hs_ctrl[h].local_down);
    a_flagged_ack_sent_mutes :
    assert property (@(posedge clk) disable iff (!clk_armed_q || !rst_n || link_reset)
        hs_pk_ctrl_valid && pk_hs_ctrl_ready && (hs_pk_ctrl.host == HostW'(h)) &&
        (hs_pk_ctrl.payload.msg_type == CTRL_DOWN_ACK) && hs_pk_ctrl.payload.flag |=>
        hs_ctrl[h].credit_mute);
    a_local_down_flushes :
    assert property (@(posedge clk) disable iff (!clk_armed_q || !rst_n)
        !host_link_up[h] || host_hot_reset[h] |-> hs_ctrl[h].ing_flush && hs_ctrl[h].egr_flush);
    // the abandon comes once per drain and only while the ingress is flushed
    a_abandon_pulse :
    assert property (@(posedge clk) disable iff (!clk_armed_q || !rst_n)
        hs_ing_abandon[h] |=> !hs_ing_abandon[h]);
    a_abandon_in_drain :
    assert property (@(posedge clk) disable iff (!clk_armed_q || !rst_n)
        hs_ing_abandon[h] |-> (hs_rg_state[h] == 2'd3) && hs_ctrl[h].ing_flush);
    // a new far host loss may start a new drain
    logic abandon_seen_q;
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        abandon_seen_q <= 1'b0;
      end else if (hs_ctrl[h].far_lost || (hs_rg_state[h] != 2'd3)) begin
        abandon_seen_q <= 1'b0;
      end else if (hs_ing_abandon[h]) begin
        abandon_seen_q <= 1'b1;
      end
    end
    a_abandon_once :
    assert property (@(posedge clk) disable iff (!clk_armed_q || !rst_n)
        hs_ing_abandon[h] |-> !abandon_seen_q);

    // A local down while up owes HOST_DOWN before the next HOST_UP, and the host stays down
    // with its egress flushed until the DOWN_ACK. A DOWN_ACK sent by this die also closes
    // both, because a far host declared lost in the cycle of the down gets one instead.
    logic host_down;
    logic sent_down;
    logic sent_up;
    logic sent_ack;
    logic rcvd_local_ack;
    logic down_owed_q;
    logic down_open_q;

    assign host_down = !host_link_up[h] || host_hot_reset[h];
    assign sent_down = hs_pk_ctrl_valid && pk_hs_ctrl_ready && (hs_pk_ctrl.host == HostW'(h)) &&
        (hs_pk_ctrl.payload.msg_type == CTRL_HOST_DOWN);
    assign sent_up = hs_pk_ctrl_valid && pk_hs_ctrl_ready && (hs_pk_ctrl.host == HostW'(h)) &&
        (hs_pk_ctrl.payload.msg_type == CTRL_HOST_UP);
    assign sent_ack = hs_pk_ctrl_valid && pk_hs_ctrl_ready && (hs_pk_ctrl.host == HostW'(h)) &&
        (hs_pk_ctrl.payload.msg_type == CTRL_DOWN_ACK);
    assign rcvd_local_ack = dfr_hs_ctrl_valid && (dfr_hs_ctrl.host == HostW'(h)) &&
        (dfr_hs_ctrl.payload.msg_type == CTRL_DOWN_ACK) && !dfr_hs_ctrl.payload.flag;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        down_owed_q <= 1'b0;
        down_open_q <= 1'b0;
      end else if (link_reset) begin
        down_owed_q <= 1'b0;
        down_open_q <= 1'b0;
      end else begin
        if (sent_down || sent_ack) begin
          down_owed_q <= 1'b0;
        end else if (host_down && hs_ctrl[h].up) begin
          down_owed_q <= 1'b1;
        end
        if (rcvd_local_ack || sent_ack) begin
          down_open_q <= 1'b0;
        end else if (host_down && hs_ctrl[h].up) begin
          down_open_q <= 1'b1;
        end
      end
    end

    a_down_before_up :
    assert property (@(posedge clk) disable iff (!clk_armed_q || !rst_n) sent_up |-> !down_owed_q);
    a_no_up_with_down_owed :
    assert property (@(posedge clk) disable iff (!clk_armed_q || !rst_n)
        hs_ctrl[h].up |-> !down_open_q);
    a_flush_until_ack :
    assert property (@(posedge clk) disable iff (!clk_armed_q || !rst_n)
        down_open_q |-> hs_ctrl[h].egr_flush);
  end

endmodule

bind lbn_host_state lbn_host_state_chk u_chk (.*);
