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
      CTRL_DOWN_ACK, CTRL_QUIESCE, CTRL_ANSWERED, CTRL_DRAINED, CTRL_STOPPED}) &&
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
    a_posted_hold_in_quiesce :
    assert property (@(posedge clk) disable iff (!clk_armed_q || !rst_n)
        hs_ctrl[h].stop_posted_credits |-> hs_ctrl[h].stop_req_credits);
    // a flagged ANSWERED always releases the P hold that the far die's report had set
    a_late_releases :
    assert property (@(posedge clk) disable iff (!clk_armed_q || !rst_n || link_reset)
        dfr_hs_ctrl_valid && (dfr_hs_ctrl.host == HostW'(h)) &&
        (dfr_hs_ctrl.payload.msg_type == CTRL_ANSWERED) && dfr_hs_ctrl.payload.flag |=>
        !hs_ctrl[h].stop_posted_credits);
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

    // messages of the host
    logic up_held;
    logic up_loaded;
    logic ack_held;
    logic ack_loaded;
    logic down_rise;
    logic rcvd_host_down;
    logic rcvd_lost_ack;
    logic far_lost_declared;
    logic window_end;
    logic up_held_q;
    logic ack_held_q;
    logic rcvd_host_down_q;
    logic rcvd_lost_ack_q;
    logic link_reset_q;
    logic host_down_q;

    assign up_held = hs_pk_ctrl_valid && (hs_pk_ctrl.host == HostW'(h)) &&
        (hs_pk_ctrl.payload.msg_type == CTRL_HOST_UP);
    assign up_loaded = up_held && !up_held_q;
    assign ack_held = hs_pk_ctrl_valid && (hs_pk_ctrl.host == HostW'(h)) &&
        (hs_pk_ctrl.payload.msg_type == CTRL_DOWN_ACK);
    assign ack_loaded = ack_held && !ack_held_q;
    assign down_rise = host_down && !host_down_q;
    assign rcvd_host_down = dfr_hs_ctrl_valid && (dfr_hs_ctrl.host == HostW'(h)) &&
        (dfr_hs_ctrl.payload.msg_type == CTRL_HOST_DOWN);
    assign rcvd_lost_ack = dfr_hs_ctrl_valid && (dfr_hs_ctrl.host == HostW'(h)) &&
        (dfr_hs_ctrl.payload.msg_type == CTRL_DOWN_ACK) && dfr_hs_ctrl.payload.flag;

    // A far_lost pulse that neither a HOST_DOWN, a flagged DOWN_ACK nor a link reset explains
    // is a far host declared lost in the cycle before.
    assign far_lost_declared = hs_ctrl[h].far_lost && !rcvd_host_down_q && !rcvd_lost_ack_q &&
        !link_reset_q;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        up_held_q        <= 1'b0;
        ack_held_q       <= 1'b0;
        rcvd_host_down_q <= 1'b0;
        rcvd_lost_ack_q  <= 1'b0;
        link_reset_q     <= 1'b0;
        host_down_q      <= 1'b0;
      end else begin
        up_held_q        <= up_held;
        ack_held_q       <= ack_held;
        rcvd_host_down_q <= rcvd_host_down;
        rcvd_lost_ack_q  <= rcvd_lost_ack;
        link_reset_q     <= link_reset;
        host_down_q      <= host_down;
      end
    end

    // The far die may take the host for up from the load of HOST_UP until this die sends
    // HOST_DOWN or DOWN_ACK, receives a flagged DOWN_ACK or declares the far host lost. A down
    // in the cycle that ends the window need not be recorded. A declared loss shows only in the
    // far_lost pulse of the next cycle, so a down is judged one cycle late.
    logic far_trust_q;
    logic far_trust;
    logic down_in_window_q;
    logic down_record;
    logic owed_q;
    logic owed;
    logic open_q;
    logic open;
    logic flush_q;
    logic flush_start;

    assign window_end = link_reset || sent_down || sent_ack || rcvd_lost_ack;
    assign far_trust = (far_trust_q && !far_lost_declared) || up_held;
    assign down_record = down_in_window_q && !far_lost_declared;
    assign owed = owed_q || down_record;
    assign open = open_q || down_record;
    assign flush_start = host_down && (hs_ctrl[h].up || (hs_rg_state[h] == 2'd3) ||
        (far_trust && !up_held));

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        far_trust_q      <= 1'b0;
        down_in_window_q <= 1'b0;
        owed_q           <= 1'b0;
        open_q           <= 1'b0;
        flush_q          <= 1'b0;
      end else begin
        far_trust_q      <= far_trust && !window_end;
        down_in_window_q <= host_down && far_trust && !window_end;
        owed_q           <= owed && !sent_down && !link_reset;
        open_q           <= open && !(rcvd_local_ack && !owed) && !link_reset;
        if (flush_start) begin
          flush_q <= 1'b1;
        end else if (hs_ctrl[h].up) begin
          flush_q <= 1'b0;
        end
      end
    end

    // recorded down, HOST_DOWN owed, exchange open, flush held
    a_no_host_up_while_open :
    assert property (@(posedge clk) disable iff (!clk_armed_q || !rst_n)
        up_loaded |-> !owed && !open_q && !host_down_q);
    a_down_ahead_of_ack :
    assert property (@(posedge clk) disable iff (!clk_armed_q || !rst_n) ack_loaded |-> !owed);
    a_not_up_while_open :
    assert property (@(posedge clk) disable iff (!clk_armed_q || !rst_n)
        hs_ctrl[h].up || hs_ctrl[h].up_armed |-> !open);
    a_flush_until_up :
    assert property (@(posedge clk) disable iff (!clk_armed_q || !rst_n)
        flush_q && !hs_ctrl[h].up |-> hs_ctrl[h].egr_flush);

    // From HOST_DOWN sent until the reinit after its DOWN_ACK no credit update crosses.
    logic mute_need_q;
    logic mute_acked_q;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        mute_need_q  <= 1'b0;
        mute_acked_q <= 1'b0;
      end else if (link_reset) begin
        mute_need_q  <= 1'b0;
        mute_acked_q <= 1'b0;
      end else if (sent_down) begin
        mute_need_q  <= 1'b1;
        mute_acked_q <= 1'b0;
      end else if (mute_acked_q && hs_ctrl[h].reinit) begin
        mute_need_q  <= 1'b0;
        mute_acked_q <= 1'b0;
      end else if (mute_need_q && rcvd_local_ack) begin
        mute_acked_q <= 1'b1;
      end
    end

    a_mute_after_down :
    assert property (@(posedge clk) disable iff (!clk_armed_q || !rst_n)
        mute_need_q |-> hs_ctrl[h].credit_mute);

    // Crossed exchange, each die sent its HOST_DOWN before its DOWN_ACK for the other's.
    // Seen here as HOST_DOWN sent while the far one is unanswered, or HOST_DOWN received
    // while the own one is unanswered. Both DOWN_ACKs then carry epoch 0, and the host
    // stays in epoch 0 until it is up again or another exchange starts.
    logic down_unacked_q;
    logic far_unanswered_q;
    logic crossed_q;
    logic crossed_end_q;
    logic crossed_set;

    assign crossed_set = (sent_down && (far_unanswered_q || rcvd_host_down)) ||
        (rcvd_host_down && down_unacked_q);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        down_unacked_q   <= 1'b0;
        far_unanswered_q <= 1'b0;
        crossed_q        <= 1'b0;
        crossed_end_q    <= 1'b0;
      end else if (link_reset) begin
        down_unacked_q   <= 1'b0;
        far_unanswered_q <= 1'b0;
        crossed_q        <= 1'b0;
        crossed_end_q    <= 1'b0;
      end else begin
        if (sent_down) begin
          down_unacked_q <= 1'b1;
        end else if (rcvd_local_ack) begin
          down_unacked_q <= 1'b0;
        end
        if (rcvd_host_down) begin
          far_unanswered_q <= 1'b1;
        end else if (sent_ack) begin
          far_unanswered_q <= 1'b0;
        end
        if (crossed_set) begin
          crossed_q <= 1'b1;
        end else if (crossed_q && !down_unacked_q && !far_unanswered_q) begin
          crossed_q <= 1'b0;
        end
        if (crossed_q && !down_unacked_q && !far_unanswered_q) begin
          crossed_end_q <= 1'b1;
        end else if (hs_ctrl[h].up || sent_down || rcvd_host_down || sent_ack ||
                     rcvd_lost_ack) begin
          crossed_end_q <= 1'b0;
        end
      end
    end

    a_crossed_ack_sent_epoch :
    assert property (@(posedge clk) disable iff (!clk_armed_q || !rst_n)
        sent_ack && crossed_q |-> !hs_pk_ctrl.payload.epoch);
    a_crossed_ack_rcvd_epoch :
    assert property (@(posedge clk) disable iff (!clk_armed_q || !rst_n || link_reset)
        rcvd_local_ack && crossed_q |-> !dfr_hs_ctrl.payload.epoch);
    a_crossed_epoch :
    assert property (@(posedge clk) disable iff (!clk_armed_q || !rst_n)
        crossed_end_q |-> !hs_ctrl[h].epoch);

    // a down arriving in each state, state codes of lbn_host_state
    localparam logic [3:0] StateDown = 4'd0;
    localparam logic [3:0] StateFarDrain = 4'd6;
    localparam logic [3:0] StateFarAck = 4'd7;

    logic [3:0] state;

    assign state = lbn_host_state.g_host[h].state_q;

    c_down_in_down :
    cover property (@(posedge clk) disable iff (!clk_armed_q || !rst_n)
        down_rise && (state == StateDown) && far_trust);
    c_down_far_drain :
    cover property (@(posedge clk) disable iff (!clk_armed_q || !rst_n)
        down_rise && (state == StateFarDrain));
    c_down_far_ack :
    cover property (@(posedge clk) disable iff (!clk_armed_q || !rst_n)
        down_rise && (state == StateFarAck));
    c_down_training :
    cover property (@(posedge clk) disable iff (!clk_armed_q || !rst_n)
        down_rise && !link_up && flush_start);
    c_crossed_down :
    cover property (@(posedge clk) disable iff (!clk_armed_q || !rst_n) crossed_set);
  end

endmodule

bind lbn_host_state lbn_host_state_chk u_chk (.*);
