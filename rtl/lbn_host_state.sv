module lbn_host_state
  import lbn_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic        link_up,
    input logic        link_reset,
    input logic [15:0] cfg_drain_time,

    input  logic [NumHosts-1:0] host_link_up,
    input  logic [NumHosts-1:0] host_hot_reset,
    output logic [NumHosts-1:0] host_far_link_up,
    output logic [NumHosts-1:0] host_far_hot_reset,

    output host_ctrl_t [NumHosts-1:0] hs_ctrl,
    input  host_stat_t [NumHosts-1:0] hs_stat,
    input  logic       [NumHosts-1:0] ing_hs_np_owed,
    output logic       [NumHosts-1:0] hs_ing_abandon,

    input  logic      dfr_hs_ctrl_valid,
    input  ctrl_msg_t dfr_hs_ctrl,
    output logic      hs_pk_ctrl_valid,
    input  logic      pk_hs_ctrl_ready,
    output ctrl_msg_t hs_pk_ctrl,

    input  logic [NumHosts-1:0]      rg_hs_quiesce_req,
    output logic [NumHosts-1:0][1:0] hs_rg_state
);

  typedef enum logic [3:0] {
    HS_DOWN,
    HS_UP,
    HS_Q_NOTIFY,
    HS_Q_DRAIN,
    HS_Q_HOLD,
    HS_Q_FINISH,
    HS_FAR_DRAIN,
    HS_FAR_ACK,
    HS_Q_ANSWER
  } hs_state_e;

  localparam logic [1:0] RegStateDown = 2'd0;
  localparam logic [1:0] RegStateUp = 2'd1;
  localparam logic [1:0] RegStateQuiesce = 2'd2;
  localparam logic [1:0] RegStateDrain = 2'd3;

  // cycles the far side waits before sampling its empty flags, so that
  // far_lost has reached the tracker and its first aborts are visible
  localparam int FarSettleCycles = 8;
  // arb_hold settles this long before STOPPED is built, because the
  // arbiter may still complete a grant it had started
  localparam int HoldSettleCycles = 4;
  localparam int GrantHistoryW = 4;
  localparam int SettleW = 3;
  // an np owed this recently may still have its abort on the way to the port
  localparam int OwedWindowCycles = 16;
  localparam int OwedWindowW = 5;

  // message sent and received this cycle
  logic                         sent_valid;
  logic                         rcv_valid;

  logic          [NumHosts-1:0] host_req;
  ctrl_payload_t [NumHosts-1:0] host_req_msg;

  // ctrl output register
  logic                         out_valid_q;
  ctrl_msg_t                    out_msg_q;
  logic          [   HostW-1:0] rr_ptr_q;
  logic                         out_load;
  logic          [   HostW-1:0] out_host;

  assign sent_valid = out_valid_q && pk_hs_ctrl_ready;
  assign rcv_valid  = dfr_hs_ctrl_valid;

  for (genvar h = 0; h < NumHosts; h++) begin : g_host
    hs_state_e                         state_q;
    hs_state_e                         state_d;
    logic                              up_sent_q;
    logic                              up_rcvd_q;
    logic                              down_wait_q;
    logic                              lost_q;
    logic                              answered_sent_q;
    logic                              answered_rcvd_q;
    logic                              far_report_q;
    logic                              reported_q;
    logic                              drained_sent_q;
    logic                              drained_rcvd_q;
    logic                              stopped_sent_q;
    logic                              stopped_rcvd_q;
    logic                              my_flag_q;
    logic                              far_flag_q;
    logic                              grant_seen_q;
    logic          [GrantHistoryW-1:0] grant_hist_q;
    logic          [      SettleW-1:0] settle_q;
    logic          [             15:0] drain_timer_q;
    logic                              drain_expired_q;
    logic                              drain_extended_q;
    logic                              abandon_q;
    logic          [  OwedWindowW-1:0] owed_window_q;
    logic                              drain_extend;
    logic                              far_hot_reset_q;
    logic                              expired_over_q;
    logic          [              1:0] reinit_owed_q;
    logic                              reinit_q;
    logic                              far_lost_q;
    logic                              local_down_q;
    logic                              link_drain_q;
    logic                              epoch_q;
    logic                              mute_q;
    logic                              mute_up_q;
    logic                              ack_drain_q;
    logic                              ack_reinit_q;
    logic                              crossed_q;
    logic                              ack_owed_q;
    logic                              down_owed_q;
    logic                              down_flush_q;
    logic                              quiesce_next_q;
    logic                              answered_next_q;
    logic                              link_lost;
    logic                              far_done;

    logic                              local_ok;
    logic                              is_up;
    logic                              in_quiesce;
    logic                              in_far;
    logic                              my_sent;
    logic                              my_rcvd;
    ctrl_type_e                        sent_type;
    ctrl_type_e                        rcv_type;
    logic                              rcv_flag;
    logic                              sent_flag;
    logic                              rcv_host_down;
    logic                              rcv_down_ack;
    logic                              rcv_lost_ack;
    logic                              ack_defer;
    logic                              leave_now;
    logic                              far_gone;
    logic                              expired_rise;
    logic                              quarantine_lost;
    logic                              host_lost;
    logic                              local_fall;
    logic                              down_due;
    logic                              down_sent;
    logic                              up_loaded;
    logic                              quiesce_repeat;
    logic                              quiesce_clear;
    logic                              far_settled;
    logic                              far_empty;
    logic                              late_request;
    logic                              rcv_report;
    logic                              rcv_late;
    logic                              drain_timeout;
    logic          [              1:0] reinit_inc;
    logic                              drained_load;
    logic                              finish_pulse;
    logic                              req;
    ctrl_payload_t                     req_msg;
    logic          [              1:0] reg_state;

    assign local_ok = host_link_up[h] && !host_hot_reset[h];
    assign is_up = (state_q == HS_UP) || in_quiesce;
    assign in_quiesce    = (state_q == HS_Q_NOTIFY) || (state_q == HS_Q_ANSWER) ||
                           (state_q == HS_Q_DRAIN) || (state_q == HS_Q_HOLD) ||
                           (state_q == HS_Q_FINISH);
    assign in_far = (state_q == HS_FAR_DRAIN) || (state_q == HS_FAR_ACK);

    // A link reset loses the far host of every tunnel that was up or draining, and of one
    // whose local host went down since it was last up, because the tracker sweep then ends
    // the old requests with aborts that the drain must flush.
    assign link_lost = link_reset && (is_up || in_far || down_flush_q);

    assign my_sent = sent_valid && (out_msg_q.host == HostW'(h));
    assign my_rcvd = rcv_valid && (dfr_hs_ctrl.host == HostW'(h));
    assign sent_type = out_msg_q.payload.msg_type;
    assign sent_flag = out_msg_q.payload.flag;
    assign rcv_type = dfr_hs_ctrl.payload.msg_type;
    assign rcv_flag = dfr_hs_ctrl.payload.flag;
    assign rcv_host_down = my_rcvd && (rcv_type == CTRL_HOST_DOWN);
    assign rcv_down_ack = my_rcvd && (rcv_type == CTRL_DOWN_ACK);
    assign rcv_lost_ack = rcv_down_ack && rcv_flag && is_up;
    assign ack_defer = rcv_lost_ack || (rcv_down_ack && rcv_flag && (state_q == HS_FAR_DRAIN));
    assign expired_rise = hs_stat[h].trk_expired_over && !expired_over_q && is_up;
    assign host_lost = expired_rise || quarantine_lost;
    assign local_fall = is_up && !local_ok;
    assign down_sent = my_sent && (sent_type == CTRL_HOST_DOWN);
    assign up_loaded = out_valid_q && (out_msg_q.host == HostW'(h)) &&
        (out_msg_q.payload.msg_type == CTRL_HOST_UP);
    assign down_due = down_owed_q || (!local_ok && up_sent_q);

    assign far_settled = drain_timer_q >= 16'(FarSettleCycles);
    assign far_empty = hs_stat[h].ing_empty && hs_stat[h].egr_empty && hs_stat[h].trk_sent_empty
        && !hs_stat[h].open_tlp;
    assign drain_timeout = drain_timer_q >= cfg_drain_time;

    // A request granted after the last report (a late NP on a credit from before the quiesce)
    // must be answered by the far controller, so the far die is told to release P credits.
    assign late_request = reported_q && !hs_stat[h].trk_sent_empty &&
        ((state_q == HS_Q_ANSWER) || (state_q == HS_Q_DRAIN) || (state_q == HS_Q_HOLD));

    // reports of the far die within this quiesce
    assign rcv_report = in_quiesce && (state_q != HS_Q_FINISH) && my_rcvd &&
        (((rcv_type == CTRL_ANSWERED) && !rcv_flag) || (rcv_type == CTRL_DRAINED));
    assign rcv_late = in_quiesce && my_rcvd && (rcv_type == CTRL_ANSWERED) && rcv_flag;

    // A request whose data beat was owed at the timer is abandoned, and the timer runs once more
    // instead of flushing the egress, so that its abort can reach the port.
    assign drain_extend = (state_q == HS_FAR_DRAIN) && drain_timeout && !(far_settled && far_empty)
        && !drain_extended_q && (ing_hs_np_owed[h] || (owed_window_q != '0));

    // The timer ends the wait for the egress only. An open TLP was nullified by the far host
    // loss that started the drain, or closed by its link reset, and its marker is already on
    // the way, so the drain waits for it.
    assign far_done = (state_q == HS_FAR_DRAIN) && !hs_stat[h].open_tlp
        && ((far_settled && far_empty) || (drain_timeout && !drain_extend));

    // late completions may never come, so a quiesce left with only quarantined
    // entries declares the far host lost instead of waiting for them
    assign quarantine_lost = ((state_q == HS_Q_ANSWER) || (state_q == HS_Q_DRAIN)) && far_empty
        && hs_stat[h].trk_quarantine;

    assign quiesce_repeat = (state_q == HS_Q_HOLD) && stopped_sent_q && stopped_rcvd_q &&
                            (my_flag_q || far_flag_q);
    assign quiesce_clear = quiesce_repeat || !in_quiesce;
    assign drained_load = out_load && (out_host == HostW'(h)) && (req_msg.msg_type == CTRL_DRAINED);
    assign far_gone = rcv_host_down || host_lost || rcv_lost_ack;
    assign leave_now = local_fall || far_gone;

    // message this host wants to send
    always_comb begin
      req     = 1'b0;
      req_msg = '0;
      unique case (state_q)
        HS_FAR_ACK: begin
          req = 1'b1;
          if (down_due) begin
            req_msg.msg_type = CTRL_HOST_DOWN;
          end else begin
            req_msg.msg_type = CTRL_DOWN_ACK;
            req_msg.flag     = lost_q;
            req_msg.epoch    = crossed_q ? 1'b0 : !epoch_q;
          end
        end
        HS_FAR_DRAIN: begin
          if (down_due) begin
            req = 1'b1;
            req_msg.msg_type = CTRL_HOST_DOWN;
          end
        end
        HS_DOWN: begin
          if (down_due) begin
            req = 1'b1;
            req_msg.msg_type = CTRL_HOST_DOWN;
          end else if (!up_sent_q && !down_wait_q && local_ok && link_up) begin
            req = 1'b1;
            req_msg.msg_type = CTRL_HOST_UP;
          end
        end
        HS_Q_NOTIFY: begin
          req = 1'b1;
          req_msg.msg_type = CTRL_QUIESCE;
        end
        HS_Q_ANSWER: begin
          if (!answered_sent_q && hs_stat[h].trk_sent_empty && !quarantine_lost) begin
            req = 1'b1;
            req_msg.msg_type = CTRL_ANSWERED;
          end
        end
        HS_Q_DRAIN: begin
          if (!drained_sent_q && far_empty && !hs_stat[h].trk_quarantine) begin
            req = 1'b1;
            req_msg.msg_type = CTRL_DRAINED;
          end
        end
        HS_Q_HOLD: begin
          if (!stopped_sent_q && (settle_q == SettleW'(HoldSettleCycles))) begin
            req              = 1'b1;
            req_msg.msg_type = CTRL_STOPPED;
            req_msg.flag     = grant_seen_q || hs_stat[h].granted || !hs_stat[h].ing_empty;
          end
        end
        default: ;
      endcase
      if (late_request) begin
        req              = 1'b1;
        req_msg.msg_type = CTRL_ANSWERED;
        req_msg.flag     = 1'b1;
      end
    end

    assign host_req[h]     = req;
    assign host_req_msg[h] = req_msg;

    // state
    always_comb begin
      state_d = state_q;
      unique case (state_q)
        HS_DOWN: begin
          if (up_sent_q && up_rcvd_q && local_ok && !down_wait_q && !down_owed_q) begin
            state_d = HS_UP;
          end
        end
        HS_UP: begin
          if ((my_rcvd && (rcv_type == CTRL_QUIESCE)) || quiesce_next_q) begin
            state_d = HS_Q_ANSWER;
          end else if (rg_hs_quiesce_req[h]) begin
            state_d = HS_Q_NOTIFY;
          end
        end
        HS_Q_NOTIFY: begin
          if ((my_sent && (sent_type == CTRL_QUIESCE)) ||
              (my_rcvd && (rcv_type == CTRL_QUIESCE))) begin
            state_d = HS_Q_ANSWER;
          end
        end
        HS_Q_ANSWER: begin
          if (answered_sent_q && answered_rcvd_q) begin
            state_d = HS_Q_DRAIN;
          end
        end
        HS_Q_DRAIN: begin
          if (drained_sent_q && drained_rcvd_q) begin
            state_d = HS_Q_HOLD;
          end
        end
        HS_Q_HOLD: begin
          if (stopped_sent_q && stopped_rcvd_q) begin
            state_d = (my_flag_q || far_flag_q) ? HS_Q_DRAIN : HS_Q_FINISH;
          end
        end
        HS_Q_FINISH: begin
          if (reinit_q) begin
            state_d = HS_UP;
          end
        end
        HS_FAR_DRAIN: begin
          if (far_done) begin
            state_d = (link_drain_q || ack_drain_q) ? HS_DOWN : HS_FAR_ACK;
          end
        end
        HS_FAR_ACK: begin
          if (my_sent && (sent_type == CTRL_DOWN_ACK)) begin
            state_d = HS_DOWN;
          end
        end
        default: state_d = HS_DOWN;
      endcase

      // host loss overrides the normal sequence
      if (local_fall) begin
        state_d = HS_DOWN;
      end
      if (far_gone) begin
        state_d = HS_FAR_DRAIN;
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        state_q <= HS_DOWN;
      end else if (link_reset) begin
        state_q <= link_lost ? HS_FAR_DRAIN : HS_DOWN;
      end else begin
        state_q <= state_d;
      end
    end

    // the far die restarted, so the drain after a link reset ends without DOWN_ACK
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        link_drain_q <= 1'b0;
      end else if (link_reset) begin
        link_drain_q <= link_lost;
      end else if (rcv_host_down || (state_q != HS_FAR_DRAIN)) begin
        link_drain_q <= 1'b0;
      end
    end

    // The far die declared this host lost and has already re-initialized, so the drain after
    // its flagged DOWN_ACK is answered by nothing. Its re-initialization waits for the end of
    // this or a drain already running, because the egress still holds the aborts of the local
    // requests.
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        ack_drain_q  <= 1'b0;
        ack_reinit_q <= 1'b0;
      end else if (link_reset) begin
        ack_drain_q  <= 1'b0;
        ack_reinit_q <= 1'b0;
      end else begin
        if (rcv_lost_ack) begin
          ack_drain_q <= 1'b1;
        end else if (rcv_host_down || host_lost || (state_q != HS_FAR_DRAIN)) begin
          ack_drain_q <= 1'b0;
        end
        if (ack_defer) begin
          ack_reinit_q <= 1'b1;
        end else if (far_done) begin
          ack_reinit_q <= 1'b0;
        end
      end
    end

    // Both hosts went down at once. Each die then sends DOWN_ACK with epoch 0 whatever its
    // own epoch, because the two epochs may differ after a quiesce that finished on one die.
    // The exchange is crossed when each die sent its HOST_DOWN before its DOWN_ACK for the
    // other, which both dies see alike whatever the order of the four events.
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        crossed_q <= 1'b0;
      end else if (link_reset) begin
        crossed_q <= 1'b0;
      end else if ((rcv_host_down && (down_wait_q || down_sent)) || (down_sent && ack_owed_q)) begin
        crossed_q <= 1'b1;
      end else if (my_sent && (sent_type == CTRL_DOWN_ACK)) begin
        crossed_q <= 1'b0;
      end
    end

    // far HOST_DOWN not answered yet
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        ack_owed_q <= 1'b0;
      end else if (link_reset) begin
        ack_owed_q <= 1'b0;
      end else if (rcv_host_down) begin
        ack_owed_q <= 1'b1;
      end else if (my_sent && (sent_type == CTRL_DOWN_ACK)) begin
        ack_owed_q <= 1'b0;
      end
    end

    // A local down is kept until its HOST_DOWN is sent, however short it was, if the far die
    // may take the host for up. A far host declared lost in the same cycle needs none,
    // because its flagged DOWN_ACK ends the far side as well.
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        down_owed_q <= 1'b0;
      end else if (link_reset || down_sent) begin
        down_owed_q <= 1'b0;
      end else if (!local_ok && (up_sent_q || up_loaded) && !host_lost) begin
        down_owed_q <= 1'b1;
      end
    end

    // the old controller's completions and aborts are flushed until the host is up again
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        down_flush_q <= 1'b0;
      end else if (!local_ok && (is_up || in_far || up_sent_q)) begin
        down_flush_q <= 1'b1;
      end else if (!link_reset && (state_d == HS_UP)) begin
        down_flush_q <= 1'b0;
      end
    end

    // bring-up and host-down flags
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        up_sent_q   <= 1'b0;
        up_rcvd_q   <= 1'b0;
        down_wait_q <= 1'b0;
        lost_q      <= 1'b0;
      end else if (link_reset) begin
        up_sent_q   <= 1'b0;
        up_rcvd_q   <= 1'b0;
        down_wait_q <= 1'b0;
        lost_q      <= 1'b0;
      end else begin
        if (my_sent && (sent_type == CTRL_HOST_UP)) begin
          up_sent_q <= 1'b1;
        end else if (my_sent && (sent_type == CTRL_HOST_DOWN || sent_type == CTRL_DOWN_ACK)) begin
          up_sent_q <= 1'b0;
        end else if (rcv_down_ack && rcv_flag) begin
          up_sent_q <= 1'b0;
        end else if (host_lost) begin
          up_sent_q <= 1'b0;
        end

        if (my_rcvd && (rcv_type == CTRL_HOST_UP)) begin
          up_rcvd_q <= 1'b1;
        end else if (rcv_host_down || rcv_down_ack || host_lost) begin
          up_rcvd_q <= 1'b0;
        end

        if (my_sent && (sent_type == CTRL_HOST_DOWN)) begin
          down_wait_q <= 1'b1;
        end else if (rcv_down_ack && !rcv_flag) begin
          down_wait_q <= 1'b0;
        end

        if (rcv_host_down) begin
          lost_q <= 1'b0;
        end else if (host_lost) begin
          lost_q <= 1'b1;
        end
      end
    end

    // quiesce handshake flags, a receive wins over the clear of a repeat
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        drained_sent_q <= 1'b0;
        drained_rcvd_q <= 1'b0;
        stopped_sent_q <= 1'b0;
        stopped_rcvd_q <= 1'b0;
        my_flag_q      <= 1'b0;
        far_flag_q     <= 1'b0;
      end else if (link_reset) begin
        drained_sent_q <= 1'b0;
        drained_rcvd_q <= 1'b0;
        stopped_sent_q <= 1'b0;
        stopped_rcvd_q <= 1'b0;
        my_flag_q      <= 1'b0;
        far_flag_q     <= 1'b0;
      end else begin
        if (quiesce_clear) begin
          drained_sent_q <= 1'b0;
          stopped_sent_q <= 1'b0;
          stopped_rcvd_q <= 1'b0;
          my_flag_q      <= 1'b0;
          far_flag_q     <= 1'b0;
        end
        if (my_rcvd && (rcv_type == CTRL_DRAINED) && (in_quiesce || state_d == HS_Q_DRAIN) &&
            (state_q != HS_Q_FINISH)) begin
          drained_rcvd_q <= 1'b1;
        end else if (quiesce_clear) begin
          drained_rcvd_q <= 1'b0;
        end
        if (my_sent && (sent_type == CTRL_DRAINED) && in_quiesce) begin
          drained_sent_q <= 1'b1;
        end
        if (my_sent && (sent_type == CTRL_STOPPED) && in_quiesce) begin
          stopped_sent_q <= 1'b1;
          my_flag_q      <= sent_flag;
        end
        if (my_rcvd && (rcv_type == CTRL_STOPPED) && in_quiesce) begin
          stopped_rcvd_q <= 1'b1;
          far_flag_q     <= rcv_flag;
        end
      end
    end

    // answer round and P credit hold, kept over repeated rounds
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        answered_sent_q <= 1'b0;
        answered_rcvd_q <= 1'b0;
        far_report_q    <= 1'b0;
        reported_q      <= 1'b0;
      end else if (link_reset) begin
        answered_sent_q <= 1'b0;
        answered_rcvd_q <= 1'b0;
        far_report_q    <= 1'b0;
        reported_q      <= 1'b0;
      end else if ((state_q == HS_UP) && quiesce_next_q) begin
        answered_sent_q <= 1'b0;
        answered_rcvd_q <= answered_next_q;
        far_report_q    <= answered_next_q;
        reported_q      <= 1'b0;
      end else if (!in_quiesce) begin
        answered_sent_q <= 1'b0;
        answered_rcvd_q <= 1'b0;
        far_report_q    <= 1'b0;
        reported_q      <= 1'b0;
      end else begin
        if (my_sent && (sent_type == CTRL_ANSWERED) && !sent_flag) begin
          answered_sent_q <= 1'b1;
        end
        if (my_rcvd && (rcv_type == CTRL_ANSWERED) && !rcv_flag && (state_q != HS_Q_HOLD) &&
            (state_q != HS_Q_FINISH)) begin
          answered_rcvd_q <= 1'b1;
        end
        if (rcv_late) begin
          far_report_q <= 1'b0;
        end else if (rcv_report) begin
          far_report_q <= 1'b1;
        end
        if (my_sent && (sent_type == CTRL_ANSWERED) && sent_flag) begin
          reported_q <= 1'b0;
        end else if (my_sent && (sent_type == CTRL_ANSWERED || sent_type == CTRL_DRAINED)) begin
          reported_q <= 1'b1;
        end
      end
    end

    // the far die may finish first and start the next quiesce while this one still waits
    // for its egress, so that QUIESCE and ANSWERED are kept for the next round
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        quiesce_next_q  <= 1'b0;
        answered_next_q <= 1'b0;
      end else if (link_reset || !in_quiesce) begin
        quiesce_next_q  <= 1'b0;
        answered_next_q <= 1'b0;
      end else begin
        if (my_rcvd && (rcv_type == CTRL_QUIESCE) &&
            ((state_q == HS_Q_HOLD) || (state_q == HS_Q_FINISH))) begin
          quiesce_next_q <= 1'b1;
        end
        if (my_rcvd && (rcv_type == CTRL_ANSWERED) && !rcv_flag &&
            ((state_q == HS_Q_HOLD) || (state_q == HS_Q_FINISH))) begin
          answered_next_q <= 1'b1;
        end
      end
    end

    // grants after DRAINED, including the few cycles before it was built
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        grant_hist_q <= '0;
        grant_seen_q <= 1'b0;
      end else begin
        grant_hist_q <= {grant_hist_q[GrantHistoryW-2:0], hs_stat[h].granted};
        if (drained_load) begin
          grant_seen_q <= hs_stat[h].granted || (|grant_hist_q);
        end else if (hs_stat[h].granted) begin
          grant_seen_q <= 1'b1;
        end
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        settle_q <= '0;
      end else if (state_q != HS_Q_HOLD) begin
        settle_q <= '0;
      end else if (settle_q != SettleW'(HoldSettleCycles)) begin
        settle_q <= settle_q + 1'b1;
      end
    end

    // far drain timer
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        drain_timer_q   <= '0;
        drain_expired_q <= 1'b0;
      end else if (link_reset) begin
        drain_timer_q   <= '0;
        drain_expired_q <= 1'b0;
      end else if (state_q != HS_FAR_DRAIN) begin
        drain_timer_q <= '0;
        if (state_q != HS_FAR_ACK) begin
          drain_expired_q <= 1'b0;
        end
      end else begin
        if (drain_extend) begin
          drain_timer_q <= '0;
        end else if (drain_timer_q != 16'hffff) begin
          drain_timer_q <= drain_timer_q + 1'b1;
        end
        if (drain_timeout && !(far_settled && far_empty) && !drain_extend) begin
          drain_expired_q <= 1'b1;
        end
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        drain_extended_q <= 1'b0;
        abandon_q        <= 1'b0;
        owed_window_q    <= '0;
      end else begin
        if (link_reset || (state_q != HS_FAR_DRAIN)) begin
          drain_extended_q <= 1'b0;
        end else if (drain_extend) begin
          drain_extended_q <= 1'b1;
        end
        abandon_q <= drain_extend && !link_reset;
        if (ing_hs_np_owed[h]) begin
          owed_window_q <= OwedWindowW'(OwedWindowCycles);
        end else if (owed_window_q != '0) begin
          owed_window_q <= owed_window_q - 1'b1;
        end
      end
    end

    // far hot reset, raised before DOWN_ACK and held until the host is up again
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        far_hot_reset_q <= 1'b0;
      end else if (link_reset) begin
        far_hot_reset_q <= far_hot_reset_q || (!link_lost && up_rcvd_q);
      end else if ((state_d == HS_FAR_ACK) || (far_done && (link_drain_q || ack_drain_q))) begin
        far_hot_reset_q <= 1'b1;
      end else if (state_d == HS_UP) begin
        far_hot_reset_q <= 1'b0;
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        expired_over_q <= 1'b0;
      end else begin
        expired_over_q <= hs_stat[h].trk_expired_over;
      end
    end

    // reinit pulses, one per DOWN_ACK sent or received and per finished quiesce
    assign finish_pulse = (state_q == HS_Q_FINISH) && hs_stat[h].egr_empty &&
                          (reinit_owed_q == '0) && !reinit_q && !leave_now;

    always_comb begin
      reinit_inc = '0;
      if (my_sent && (sent_type == CTRL_DOWN_ACK)) begin
        reinit_inc = reinit_inc + 2'd1;
      end
      if (rcv_down_ack && !ack_defer) begin
        reinit_inc = reinit_inc + 2'd1;
      end
      if (far_done && ack_reinit_q) begin
        reinit_inc = reinit_inc + 2'd1;
      end
    end

    // pulses are kept a cycle apart so that every one flips the epoch, and a
    // finished quiesce keeps arb_hold through its pulse
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        reinit_owed_q <= '0;
        reinit_q      <= 1'b0;
      end else if (link_reset) begin
        reinit_owed_q <= '0;
        reinit_q      <= 1'b0;
      end else begin
        reinit_q      <= ((reinit_owed_q != '0) && !reinit_q) || finish_pulse;
        reinit_owed_q <= reinit_owed_q + reinit_inc - 2'((reinit_owed_q != '0) && !reinit_q);
      end
    end

    // credit epoch, taken from a DOWN_ACK either way and flipped by a finished quiesce
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        epoch_q <= 1'b0;
      end else if (link_reset) begin
        epoch_q <= 1'b0;
      end else if (rcv_down_ack) begin
        epoch_q <= dfr_hs_ctrl.payload.epoch;
      end else if (my_sent && (sent_type == CTRL_DOWN_ACK)) begin
        epoch_q <= out_msg_q.payload.epoch;
      end else if (finish_pulse) begin
        epoch_q <= !epoch_q;
      end
    end

    // credit updates of the host are neither sent nor applied from HOST_DOWN until the
    // re-initialization after DOWN_ACK, because the far die may already be in the epoch
    // that this die held before the reset
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        mute_q <= 1'b0;
      end else if (link_reset) begin
        mute_q <= 1'b0;
      end else if (out_load && (out_host == HostW'(h)) && (req_msg.msg_type == CTRL_HOST_DOWN)) begin
        mute_q <= 1'b1;
      end else if (rcv_lost_ack) begin
        mute_q <= 1'b1;
      end else if (reinit_q && !down_wait_q && !ack_reinit_q && !down_owed_q) begin
        mute_q <= 1'b0;
      end
    end

    // After a flagged DOWN_ACK the far die may still send updates of its old epoch, which can
    // equal the one just taken, so nothing is sent or applied until its HOST_UP.
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        mute_up_q <= 1'b0;
      end else if (link_reset) begin
        mute_up_q <= 1'b0;
      end else if (my_sent && (sent_type == CTRL_DOWN_ACK) && sent_flag) begin
        mute_up_q <= 1'b1;
      end else if (my_rcvd && (rcv_type == CTRL_HOST_UP)) begin
        mute_up_q <= 1'b0;
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        far_lost_q   <= 1'b0;
        local_down_q <= 1'b0;
      end else if (link_reset) begin
        far_lost_q   <= link_lost;
        local_down_q <= 1'b0;
      end else begin
        far_lost_q   <= far_gone;
        local_down_q <= rcv_down_ack && !rcv_flag;
      end
    end

    // outputs
    assign hs_ctrl[h].up = is_up;
    assign hs_ctrl[h].up_armed = (state_q == HS_DOWN) && up_sent_q && local_ok && !down_wait_q &&
        !down_owed_q;
    assign hs_ctrl[h].ing_accept = is_up;
    assign hs_ctrl[h].ing_flush = !local_ok || in_far;
    assign hs_ctrl[h].egr_flush = !local_ok || drain_expired_q || down_flush_q;
    assign hs_ctrl[h].stop_req_credits = in_quiesce;
    assign hs_ctrl[h].stop_posted_credits = in_quiesce && far_report_q;
    assign hs_ctrl[h].arb_hold = {NumClasses{(state_q == HS_Q_HOLD) || (state_q == HS_Q_FINISH)}};
    assign hs_ctrl[h].reinit = reinit_q;
    assign hs_ctrl[h].epoch_load = reinit_q;
    assign hs_ctrl[h].epoch = epoch_q;
    assign hs_ctrl[h].credit_mute = mute_q || mute_up_q;
    assign hs_ctrl[h].far_lost = far_lost_q;
    assign hs_ctrl[h].local_down = local_down_q;
    assign hs_ctrl[h].drain_late = (state_q == HS_FAR_DRAIN)
        && (drain_timeout || drain_extended_q || drain_expired_q);
    assign hs_ing_abandon[h] = abandon_q;

    assign host_far_link_up[h] = is_up;
    assign host_far_hot_reset[h] = far_hot_reset_q;

    always_comb begin
      if (in_quiesce) begin
        reg_state = RegStateQuiesce;
      end else if (in_far || down_wait_q) begin
        reg_state = RegStateDrain;
      end else if (state_q == HS_UP) begin
        reg_state = RegStateUp;
      end else begin
        reg_state = RegStateDown;
      end
    end

    assign hs_rg_state[h] = reg_state;
  end

  // ctrl message arbiter, round robin over hosts
  logic [NumHosts-1:0] req_masked;
  logic                out_found;

  always_comb begin
    for (int h = 0; h < NumHosts; h++) begin
      req_masked[h] = host_req[h] && !(out_valid_q && (out_msg_q.host == HostW'(h)));
    end
  end

  always_comb begin
    out_found = 1'b0;
    out_host  = rr_ptr_q;
    for (int i = 0; i < NumHosts; i++) begin
      if (!out_found && req_masked[HostW'(rr_ptr_q+HostW'(i))]) begin
        out_found = 1'b1;
        out_host  = HostW'(rr_ptr_q + HostW'(i));
      end
    end
  end

  assign out_load = out_found && (!out_valid_q || pk_hs_ctrl_ready);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid_q <= 1'b0;
      out_msg_q   <= '0;
      rr_ptr_q    <= '0;
    end else if (link_reset) begin
      out_valid_q <= 1'b0;
    end else if (out_load) begin
      out_valid_q       <= 1'b1;
      out_msg_q.host    <= out_host;
      out_msg_q.payload <= host_req_msg[out_host];
      rr_ptr_q          <= out_host + 1'b1;
    end else if (pk_hs_ctrl_ready) begin
      out_valid_q <= 1'b0;
    end
  end

  assign hs_pk_ctrl_valid = out_valid_q;
  assign hs_pk_ctrl       = out_msg_q;

endmodule
