module lbn_mgmt
  import lbn_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic        link_up,
    input logic        link_reset,
    input logic [15:0] cfg_retry_timer,

    input  logic                rg_mg_req_valid,
    output logic                mg_rg_req_ready,
    input  logic                rg_mg_req_write,
    input  logic [ApbAddrW-1:0] rg_mg_req_addr,
    input  logic [ApbDataW-1:0] rg_mg_req_wdata,
    input  logic [         3:0] rg_mg_req_strb,
    output logic                mg_rg_rsp_valid,
    output logic [ApbDataW-1:0] mg_rg_rsp_rdata,
    output logic                mg_rg_rsp_err,

    output logic                mg_rg_tgt_valid,
    input  logic                rg_mg_tgt_ready,
    output logic                mg_rg_tgt_write,
    output logic [ApbAddrW-1:0] mg_rg_tgt_addr,
    output logic [ApbDataW-1:0] mg_rg_tgt_wdata,
    output logic [         3:0] mg_rg_tgt_strb,
    input  logic                rg_mg_tgt_rsp_valid,
    input  logic [ApbDataW-1:0] rg_mg_tgt_rsp_rdata,
    input  logic                rg_mg_tgt_rsp_err,

    input  logic      dfr_mg_valid,
    input  mgmt_msg_t dfr_mg_msg,
    output logic      mg_pk_valid,
    input  logic      pk_mg_ready,
    output mgmt_msg_t mg_pk_msg,

    input  logic cm_mg_credit_ok,
    output logic mg_cm_req_sent,
    output logic mg_cm_req_freed
);

  localparam int RetryLimit = 4;
  localparam int RetryW = 3;
  localparam int NumTags = 2 ** MgmtTagW;
  localparam int TgtBuffers = 2;
  localparam int TgtCountW = $clog2(TgtBuffers + 1);

  typedef enum logic [1:0] {
    RQ_IDLE,
    RQ_SEND,
    RQ_WAIT
  } rq_state_e;

  typedef enum logic [1:0] {
    TG_IDLE,
    TG_EXEC,
    TG_WAIT,
    TG_RESP
  } tg_state_e;

  typedef struct packed {
    logic                write;
    logic [ApbAddrW-1:0] addr;
    logic [ApbDataW-1:0] wdata;
    logic [3:0]          strb;
  } access_key_t;

  typedef struct packed {
    logic [MgmtTagW-1:0] tag;
    access_key_t         key;
  } tgt_req_t;

  typedef struct packed {
    logic                valid;
    access_key_t         key;
    logic [ApbDataW-1:0] rdata;
    logic                err;
  } tag_entry_t;

  // output register shared by requests and responses
  logic      out_valid_q;
  mgmt_msg_t out_msg_q;
  logic      out_free;
  logic      load_rsp;
  logic      load_req;

  assign out_free = !out_valid_q || pk_mg_ready;

  // requester
  rq_state_e                  rq_state_q;
  logic        [MgmtTagW-1:0] rq_tag_q;
  access_key_t                rq_key_q;
  logic        [        15:0] rq_timer_q;
  logic        [  RetryW-1:0] rq_retries_q;
  logic                       rq_accept;
  logic                       rq_rsp_match;
  logic                       rq_retry;
  logic                       rq_link_lost;
  logic                       rq_timeout;
  logic                       rq_give_up;
  logic                       rsp_valid_q;
  logic        [ApbDataW-1:0] rsp_rdata_q;
  logic                       rsp_err_q;

  assign mg_rg_req_ready = (rq_state_q == RQ_IDLE);
  assign rq_accept = rg_mg_req_valid && mg_rg_req_ready;
  assign rq_rsp_match    = dfr_mg_valid && dfr_mg_msg.is_resp &&
                           (dfr_mg_msg.payload.tag == rq_tag_q) &&
                           ((rq_state_q == RQ_SEND) || (rq_state_q == RQ_WAIT));
  assign load_req        = (rq_state_q == RQ_SEND) && !rq_rsp_match && link_up &&
                           cm_mg_credit_ok && out_free && !load_rsp && !link_reset;

  // A retrain keeps the link layer, so an earlier copy is still delivered. A retry that finds
  // the link down waits for it, and its period keeps running so that a link that never returns
  // still ends the access.
  assign rq_retry = (rq_state_q == RQ_SEND) && (rq_retries_q != '0);
  assign rq_link_lost = (rq_state_q == RQ_SEND) && !rq_retry && !link_up;
  assign rq_timeout = ((rq_state_q == RQ_WAIT) || (rq_retry && !link_up)) &&
      (rq_timer_q >= cfg_retry_timer);
  assign rq_give_up = rq_timeout && (rq_retries_q == RetryW'(RetryLimit));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rq_state_q   <= RQ_IDLE;
      rq_tag_q     <= '0;
      rq_key_q     <= '0;
      rq_timer_q   <= '0;
      rq_retries_q <= '0;
    end else begin
      unique case (rq_state_q)
        RQ_IDLE: begin
          if (rq_accept && link_up && !link_reset) begin
            rq_state_q     <= RQ_SEND;
            rq_tag_q       <= rq_tag_q + 1'b1;
            rq_key_q.write <= rg_mg_req_write;
            rq_key_q.addr  <= rg_mg_req_addr;
            rq_key_q.wdata <= rg_mg_req_wdata;
            rq_key_q.strb  <= rg_mg_req_strb;
            rq_retries_q   <= '0;
          end
        end
        RQ_SEND: begin
          if (rq_rsp_match || link_reset || rq_link_lost || rq_give_up) begin
            rq_state_q <= RQ_IDLE;
          end else if (load_req) begin
            rq_state_q <= RQ_WAIT;
            rq_timer_q <= '0;
          end else if (rq_timeout) begin
            rq_retries_q <= rq_retries_q + 1'b1;
            rq_timer_q   <= '0;
          end else if (rq_timer_q != 16'hffff) begin
            rq_timer_q <= rq_timer_q + 1'b1;
          end
        end
        RQ_WAIT: begin
          if (rq_rsp_match || link_reset || rq_give_up) begin
            rq_state_q <= RQ_IDLE;
          end else if (rq_timeout) begin
            rq_state_q   <= RQ_SEND;
            rq_retries_q <= rq_retries_q + 1'b1;
            rq_timer_q   <= '0;
          end else if (rq_timer_q != 16'hffff) begin
            rq_timer_q <= rq_timer_q + 1'b1;
          end
        end
        default: rq_state_q <= RQ_IDLE;
      endcase
    end
  end

  // response to the register file, an error when the link is lost or reset or retries run out
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rsp_valid_q <= 1'b0;
      rsp_rdata_q <= '0;
      rsp_err_q   <= 1'b0;
    end else begin
      rsp_valid_q <= 1'b0;
      if (rq_accept && (!link_up || link_reset)) begin
        rsp_valid_q <= 1'b1;
        rsp_rdata_q <= '0;
        rsp_err_q   <= 1'b1;
      end else if (rq_rsp_match) begin
        rsp_valid_q <= 1'b1;
        rsp_rdata_q <= dfr_mg_msg.payload.data;
        rsp_err_q   <= dfr_mg_msg.payload.write_or_err;
      end else if (((rq_state_q != RQ_IDLE) && link_reset) || rq_link_lost || rq_give_up) begin
        rsp_valid_q <= 1'b1;
        rsp_rdata_q <= '0;
        rsp_err_q   <= 1'b1;
      end
    end
  end

  assign mg_rg_rsp_valid = rsp_valid_q;
  assign mg_rg_rsp_rdata = rsp_rdata_q;
  assign mg_rg_rsp_err   = rsp_err_q;

  // target request buffers
  tgt_req_t                 tgt_head;
  tgt_req_t                 tgt_in;
  logic                     tgt_head_valid;
  logic                     tgt_push;
  /* verilator lint_off UNUSEDSIGNAL */
  // the request credit keeps the buffers from overflowing, the checker watches it
  logic                     tgt_push_ready;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                     tgt_pop;
  logic     [TgtCountW-1:0] tgt_count;

  assign tgt_push         = dfr_mg_valid && !dfr_mg_msg.is_resp;
  assign tgt_in.tag       = dfr_mg_msg.payload.tag;
  assign tgt_in.key.write = dfr_mg_msg.payload.write_or_err;
  assign tgt_in.key.addr  = dfr_mg_msg.payload.addr;
  assign tgt_in.key.wdata = dfr_mg_msg.payload.data;
  assign tgt_in.key.strb  = dfr_mg_msg.payload.strb;

  lbn_sync_fifo #(
      .WIDTH($bits(tgt_req_t)),
      .DEPTH(TgtBuffers)
  ) u_tgt_fifo (
      .clk     (clk),
      .rst_n   (rst_n),
      .wr_valid(tgt_push),
      .wr_ready(tgt_push_ready),
      .wr_data (tgt_in),
      .rd_valid(tgt_head_valid),
      .rd_ready(tgt_pop),
      .rd_data (tgt_head),
      .count   (tgt_count)
  );

  // target execution
  tg_state_e                  tg_state_q;
  tag_entry_t [  NumTags-1:0] tag_table_q;
  tag_entry_t                 tag_hit_entry;
  logic                       tag_hit;
  logic       [ ApbDataW-1:0] tg_rdata_q;
  logic                       tg_err_q;
  logic                       tg_drop_q;
  logic       [TgtCountW-1:0] tg_purge_q;
  logic                       tg_purge;
  logic                       tg_done;
  logic                       tg_busy_on;

  assign tag_hit_entry = tag_table_q[tgt_head.tag];
  assign tag_hit = tag_hit_entry.valid && (tag_hit_entry.key == tgt_head.key);

  // entries queued before a link reset belong to the old far requester
  assign tg_purge = (tg_state_q == TG_IDLE) && tgt_head_valid && (tg_purge_q != '0);
  assign tg_done = (tg_state_q == TG_WAIT) && rg_mg_tgt_rsp_valid;
  assign load_rsp = (tg_state_q == TG_RESP) && out_free && !link_reset;
  assign tgt_pop = tg_purge || load_rsp || (tg_done && (tg_drop_q || link_reset));

  assign tg_busy_on = (tg_state_q == TG_EXEC) || ((tg_state_q == TG_WAIT) && !rg_mg_tgt_rsp_valid);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tg_state_q <= TG_IDLE;
      tg_rdata_q <= '0;
      tg_err_q   <= 1'b0;
    end else begin
      unique case (tg_state_q)
        TG_IDLE: begin
          if (tgt_head_valid && !tg_purge && !link_reset) begin
            if (tag_hit) begin
              tg_state_q <= TG_RESP;
              tg_rdata_q <= tag_hit_entry.rdata;
              tg_err_q   <= tag_hit_entry.err;
            end else begin
              tg_state_q <= TG_EXEC;
            end
          end
        end
        TG_EXEC: begin
          if (rg_mg_tgt_ready) begin
            tg_state_q <= TG_WAIT;
          end
        end
        TG_WAIT: begin
          if (rg_mg_tgt_rsp_valid) begin
            tg_state_q <= (tg_drop_q || link_reset) ? TG_IDLE : TG_RESP;
            tg_rdata_q <= rg_mg_tgt_rsp_rdata;
            tg_err_q   <= rg_mg_tgt_rsp_err;
          end
        end
        TG_RESP: begin
          if (link_reset) begin
            tg_state_q <= TG_IDLE;
          end else if (load_rsp) begin
            tg_state_q <= TG_IDLE;
          end
        end
        default: tg_state_q <= TG_IDLE;
      endcase
    end
  end

  // link reset bookkeeping
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tg_drop_q  <= 1'b0;
      tg_purge_q <= '0;
    end else if (link_reset) begin
      tg_drop_q  <= tg_busy_on;
      tg_purge_q <= tgt_count - TgtCountW'(tgt_pop) - TgtCountW'(tg_busy_on);
    end else begin
      if (tg_done) begin
        tg_drop_q <= 1'b0;
      end
      if (tg_purge) begin
        tg_purge_q <= tg_purge_q - 1'b1;
      end
    end
  end

  // last response per requester tag. Storing tag t forgets tag t+8, so only a
  // retry of one of the last few requests can match.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tag_table_q <= '0;
    end else if (link_reset) begin
      for (int t = 0; t < NumTags; t++) begin
        tag_table_q[t].valid <= 1'b0;
      end
    end else if (tg_done && !tg_drop_q) begin
      tag_table_q[tgt_head.tag].valid                      <= 1'b1;
      tag_table_q[tgt_head.tag].key                        <= tgt_head.key;
      tag_table_q[tgt_head.tag].rdata                      <= rg_mg_tgt_rsp_rdata;
      tag_table_q[tgt_head.tag].err                        <= rg_mg_tgt_rsp_err;
      tag_table_q[tgt_head.tag^MgmtTagW'(NumTags/2)].valid <= 1'b0;
    end
  end

  assign mg_rg_tgt_valid = (tg_state_q == TG_EXEC);
  assign mg_rg_tgt_write = tgt_head.key.write;
  assign mg_rg_tgt_addr  = tgt_head.key.addr;
  assign mg_rg_tgt_wdata = tgt_head.key.wdata;
  assign mg_rg_tgt_strb  = tgt_head.key.strb;

  // output register, responses first because they need no credit
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid_q <= 1'b0;
      out_msg_q   <= '0;
    end else if (link_reset) begin
      out_valid_q <= 1'b0;
    end else if (load_rsp) begin
      out_valid_q                    <= 1'b1;
      out_msg_q                      <= '0;
      out_msg_q.is_resp              <= 1'b1;
      out_msg_q.payload.tag          <= tgt_head.tag;
      out_msg_q.payload.addr         <= tgt_head.key.addr;
      out_msg_q.payload.strb         <= tgt_head.key.strb;
      out_msg_q.payload.data         <= tg_rdata_q;
      out_msg_q.payload.write_or_err <= tg_err_q;
    end else if (load_req) begin
      out_valid_q                    <= 1'b1;
      out_msg_q                      <= '0;
      out_msg_q.payload.tag          <= rq_tag_q;
      out_msg_q.payload.addr         <= rq_key_q.addr;
      out_msg_q.payload.strb         <= rq_key_q.strb;
      out_msg_q.payload.data         <= rq_key_q.wdata;
      out_msg_q.payload.write_or_err <= rq_key_q.write;
    end else if (pk_mg_ready) begin
      out_valid_q <= 1'b0;
    end
  end

  assign mg_pk_valid = out_valid_q;
  assign mg_pk_msg   = out_msg_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mg_cm_req_sent  <= 1'b0;
      mg_cm_req_freed <= 1'b0;
    end else begin
      mg_cm_req_sent  <= load_req;
      mg_cm_req_freed <= load_rsp;
    end
  end

endmodule
