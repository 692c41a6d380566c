module lbn_train_ctrl
  import lbn_pkg::*;
  import lbn_phy_pkg::*;
#(
    parameter bit LANE_REPAIR_EN = LaneRepairEnDefault
) (
    input  logic               clk,
    input  logic               rst_n,
    output ptx_ctrl_t          tc_ptx_ctrl,
    input  ptx_stat_t          ptx_tc_stat,
    input  prx_stat_t          prx_tc_stat,
    input  logic               lrx_tc_retrain_req,
    input  logic               lrx_tc_far_retrain,
    input  logic               ltx_tc_retrain_req,
    output logic               tc_link_up,
    output logic               tc_link_reset,
    output logic               tc_ltx_replay_req,
    output phy_status_t        tc_rg_status,
    output logic        [15:0] tc_rg_far_retrain_count
);

  localparam int TrainTimeout = 8192;
  localparam int SodTimeout = 1024;
  localparam int TimerW = $clog2(TrainTimeout + 1);
  localparam int SodTimerW = $clog2(SodTimeout + 1);
  localparam int HalfLanes = DataLanes / 2;

  typedef enum logic [2:0] {
    T_START   = 3'd0,
    T_HUNT_GO = 3'd1,
    T_HUNT    = 3'd2,
    T_DECIDED = 3'd3,
    T_READY   = 3'd4,
    T_SOD     = 3'd5,
    T_LINK    = 3'd6,
    T_UP      = 3'd7
  } train_fsm_e;

  // lane map from one lane check
  function automatic lane_decision_t decide(input logic [NumLanes-1:0] good);
    lane_decision_t                 result;
    logic           [DataLanes-1:0] data_bad;
    logic           [ LaneIdxW-1:0] bad_count;
    logic           [ LaneIdxW-1:0] bad_lane;
    result    = '0;
    data_bad  = ~good[DataLanes-1:0];
    bad_count = '0;
    bad_lane  = '0;
    for (int l = DataLanes - 1; l >= 0; l--) begin
      if (data_bad[l]) begin
        bad_count = bad_count + 1'b1;
        bad_lane  = LaneIdxW'(l);
      end
    end
    if (bad_count == '0) begin
      result.valid = 1'b1;
    end else if (LANE_REPAIR_EN && bad_count == LaneIdxW'(1) && good[SpareLane]) begin
      result.valid          = 1'b1;
      result.map.spare_used = 1'b1;
      result.map.spare_for  = bad_lane;
    end else if (LANE_REPAIR_EN && data_bad[HalfLanes-1:0] == '0) begin
      result.valid        = 1'b1;
      result.map.width_x8 = 1'b1;
    end else if (LANE_REPAIR_EN && data_bad[DataLanes-1:HalfLanes] == '0) begin
      result.valid        = 1'b1;
      result.map.width_x8 = 1'b1;
      result.map.x8_upper = 1'b1;
    end
    return result;
  endfunction

  // word domain status into the core
  ptx_stat_t tx_stat_s;
  logic      snap_req_s;
  logic      snap_ack_q;
  prx_snap_t snap_q;

  lbn_sync_bit #(
      .WIDTH($bits(ptx_stat_t))
  ) u_tx_stat_sync (
      .clk  (clk),
      .rst_n(rst_n),
      .d    (ptx_tc_stat),
      .q    (tx_stat_s)
  );

  lbn_sync_bit u_snap_req_sync (
      .clk  (clk),
      .rst_n(rst_n),
      .d    (prx_tc_stat.snap_req),
      .q    (snap_req_s)
  );

  // the receive domain holds its snapshot until snap_ack returns
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      snap_ack_q <= 1'b0;
      snap_q     <= '0;
    end else if (snap_req_s != snap_ack_q) begin
      snap_ack_q <= snap_req_s;
      snap_q     <= prx_tc_stat.snap;
    end
  end

  // control out, fields settle a cycle before req moves
  ptx_ctrl_t ctrl_q;
  ptx_ctrl_t ctrl_next;
  logic      req_q;
  logic      pend_q;
  logic      issue;
  logic      busy;
  logic      local_fresh_q;

  assign busy = pend_q || (tx_stat_s.ctrl_ack != req_q) || (snap_q.ctrl_ack != req_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctrl_q <= '0;
      req_q  <= 1'b0;
      pend_q <= 1'b0;
    end else if (pend_q) begin
      req_q  <= !req_q;
      pend_q <= 1'b0;
    end else if (issue) begin
      ctrl_q <= ctrl_next;
      pend_q <= 1'b1;
    end
  end

  always_comb begin
    tc_ptx_ctrl             = ctrl_q;
    tc_ptx_ctrl.req         = req_q;
    tc_ptx_ctrl.rx_snap_ack = snap_ack_q;
    tc_ptx_ctrl.fresh       = local_fresh_q;
  end

  // training sequence
  train_fsm_e                     state_q;
  logic           [   TimerW-1:0] timer_q;
  logic           [SodTimerW-1:0] sod_timer_q;
  logic                           far_fresh_q;
  logic                           link_up_q;
  logic                           link_reset_q;
  logic                           replay_q;
  logic           [ NumLanes-1:0] lane_good_q;
  logic           [         15:0] retrain_count_q;
  logic           [         15:0] far_retrain_count_q;
  lane_decision_t                 decision;
  logic                           far_ready;
  logic                           far_behind;
  logic                           link_fault;
  logic                           timeout;
  logic                           sod_timeout;

  assign decision = decide(snap_q.lane_good);
  assign far_ready  = snap_q.receiving ||
      (snap_q.far_valid && (snap_q.far_adv.state == TS_READY || snap_q.far_adv.state == TS_SOD));
  assign far_behind = !snap_q.receiving && snap_q.far_valid &&
      (snap_q.far_adv.state == TS_HUNT || snap_q.far_adv.state == TS_DECIDED);
  assign timeout = (timer_q == TimerW'(TrainTimeout));
  assign sod_timeout = (sod_timer_q == SodTimerW'(SodTimeout));

  assign link_fault = lrx_tc_retrain_req || lrx_tc_far_retrain || ltx_tc_retrain_req ||
      !tx_stat_s.sending ||
      (!busy && (!snap_q.receiving || snap_q.train_seen || snap_q.lane_lost ||
                 snap_q.parity_excess));

  always_comb begin
    issue     = 1'b0;
    ctrl_next = ctrl_q;
    case (state_q)
      T_START: begin
        issue              = !busy;
        ctrl_next          = '0;
        ctrl_next.tx_state = TS_HUNT;
        ctrl_next.rx_cmd   = RX_IDLE;
      end
      T_HUNT_GO: begin
        issue            = !busy;
        ctrl_next.rx_cmd = RX_HUNT;
      end
      T_HUNT: begin
        issue                     = !busy && snap_q.check_done && decision.valid;
        ctrl_next.tx_state        = TS_DECIDED;
        ctrl_next.decision        = decision;
        ctrl_next.rx_map          = decision.map;
        ctrl_next.rx_cmd          = RX_DATA;
        ctrl_next.rx_parity_check = snap_q.lane_good[SpareLane] && !decision.map.spare_used;
      end
      T_DECIDED: begin
        issue              = !busy && snap_q.far_valid && snap_q.far_adv.decision.valid;
        ctrl_next.tx_state = TS_READY;
        ctrl_next.tx_map   = snap_q.far_adv.decision.map;
      end
      T_READY: begin
        issue             = !busy && far_ready;
        ctrl_next.tx_data = 1'b1;
      end
      default: ;
    endcase
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q             <= T_START;
      timer_q             <= '0;
      sod_timer_q         <= '0;
      local_fresh_q       <= 1'b1;
      far_fresh_q         <= 1'b0;
      link_up_q           <= 1'b0;
      link_reset_q        <= 1'b0;
      replay_q            <= 1'b0;
      lane_good_q         <= '0;
      retrain_count_q     <= '0;
      far_retrain_count_q <= '0;
    end else begin
      link_reset_q <= 1'b0;
      replay_q     <= 1'b0;
      if (state_q == T_UP || state_q == T_START) begin
        timer_q <= '0;
      end else if (!timeout) begin
        timer_q <= timer_q + 1'b1;
      end
      // A lost start-of-data set leaves the far die sending flits while this
      // receiver still waits for it, so the wait is cut short.
      if (state_q != T_SOD) begin
        sod_timer_q <= '0;
      end else if (!sod_timeout) begin
        sod_timer_q <= sod_timer_q + 1'b1;
      end
      if (state_q inside {T_HUNT, T_DECIDED, T_READY, T_SOD} && !busy && snap_q.far_valid &&
          snap_q.far_adv.fresh) begin
        far_fresh_q <= 1'b1;
      end
      case (state_q)
        T_START: begin
          far_fresh_q <= 1'b0;
          if (issue) begin
            state_q <= T_HUNT_GO;
          end
        end
        T_HUNT_GO: begin
          if (issue) begin
            state_q <= T_HUNT;
          end
        end
        T_HUNT: begin
          if (issue) begin
            state_q     <= T_DECIDED;
            lane_good_q <= snap_q.lane_good;
          end else if (timeout || (!busy && snap_q.check_done)) begin
            state_q <= T_START;
          end
        end
        T_DECIDED: begin
          if (issue) begin
            state_q <= T_READY;
          end else if (timeout) begin
            state_q <= T_START;
          end
        end
        T_READY: begin
          if (issue) begin
            state_q <= T_SOD;
          end else if (timeout) begin
            state_q <= T_START;
          end
        end
        T_SOD: begin
          if (!busy && tx_stat_s.sending && snap_q.receiving) begin
            state_q      <= T_LINK;
            link_reset_q <= local_fresh_q || far_fresh_q;
          end else if (timeout || sod_timeout || (!busy && far_behind)) begin
            state_q <= T_START;
          end
        end
        T_LINK: begin
          state_q       <= T_UP;
          link_up_q     <= 1'b1;
          replay_q      <= !link_reset_q;
          local_fresh_q <= 1'b0;
        end
        default: begin
          if (link_fault) begin
            state_q   <= T_START;
            link_up_q <= 1'b0;
            if (retrain_count_q != '1) begin
              retrain_count_q <= retrain_count_q + 1'b1;
            end
            if (lrx_tc_far_retrain && far_retrain_count_q != '1) begin
              far_retrain_count_q <= far_retrain_count_q + 1'b1;
            end
          end
        end
      endcase
    end
  end

  assign tc_link_up              = link_up_q;
  assign tc_link_reset           = link_reset_q;
  assign tc_ltx_replay_req       = replay_q;
  assign tc_rg_far_retrain_count = far_retrain_count_q;

  always_comb begin
    tc_rg_status               = '0;
    tc_rg_status.link_up       = link_up_q;
    tc_rg_status.training      = !link_up_q;
    tc_rg_status.width_x8      = ctrl_q.rx_map.width_x8;
    tc_rg_status.x8_upper      = ctrl_q.rx_map.x8_upper;
    tc_rg_status.spare_used    = ctrl_q.rx_map.spare_used;
    tc_rg_status.spare_for     = ctrl_q.rx_map.spare_for;
    tc_rg_status.lane_good     = lane_good_q;
    tc_rg_status.retrain_count = retrain_count_q;
    tc_rg_status.lane_err      = snap_q.lane_err;
  end

endmodule
