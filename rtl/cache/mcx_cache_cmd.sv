// Context cache command sequencer
module mcx_cache_cmd
  import mcx_pkg::*;
  import mcx_cache_pkg::*;
(
    input logic clk,
    input logic rst_n,

    mcx_cache_cmd_if.server cmd,

    // Work for the decision stage
    output logic        op_valid,
    input  logic        op_ready,
    output stage_item_t op_item,

    // Results from the decision stage
    input logic grant_valid,
    input slot_t grant_slot,
    input logic grant_rec_valid,
    input logic grant_from_fill,
    input logic grant_blocked,
    input logic grant_error,
    input crypto_ctx_t grant_ctx,
    input logic step_done,
    input logic step_more,

    // Crypto array access
    output logic        array_valid,
    input  logic        array_ready,
    output logic        array_write,
    output slot_t       array_slot,
    output crypto_ctx_t array_data,
    input  logic        array_read_valid,
    input  crypto_ctx_t array_read_data,

    // Per-slot fields of an install or an update
    output logic         fields_valid,
    input  logic         fields_done,
    output slot_t        fields_slot,
    output sa_t          fields_sa,
    output dir_e         fields_dir,
    output logic         fields_life_only,
    output slot_fields_t fields_data,

    // Old context kept by an update
    input  logic                              old_free,
    input  logic        [OLD_CTX_ENTRIES-1:0] old_live,
    input  slot_t       [OLD_CTX_ENTRIES-1:0] old_slot,
    output crypto_ctx_t                       old_ctx,

    // Write-backs in flight
    input logic [WB_DEPTH-1:0] wb_inflight,
    input sa_t  [WB_DEPTH-1:0] wb_sa,
    input logic                wb_idle,
    input logic                wb_error
);

  typedef enum logic [3:0] {
    CMD_IDLE,
    CMD_STEP,
    CMD_WAIT_STEP,
    CMD_WAIT_GRANT,
    CMD_READ,
    CMD_READ_WAIT,
    CMD_WRITE,
    CMD_FIELDS,
    CMD_DRAIN,
    CMD_WB_WAIT,
    CMD_RESPOND
  } cmd_state_e;

  localparam int unsigned PollWidth = 4;

  cmd_state_e state;
  cache_op_e op_q;
  sa_t sa_q;
  tenant_t tenant_q;
  crypto_ctx_t ctx_q;
  slot_t slot_q;
  logic deleted_q;
  logic blocked_q;
  logic refuse_q;
  logic refused_q;
  logic refused;
  cmd_status_e status_q;
  set_t flush_set;
  mshr_t flush_overflow;
  logic flush_in_overflow;
  logic [PollWidth-1:0] poll;
  logic old_pending;
  logic wb_pending;
  logic read_for_update;

  assign cmd.req_ready = rst_n && state == CMD_IDLE;

  // A lock refused for a blocked SA holds nothing, so its unlock is answered at once
  assign refused = !grant_from_fill && grant_blocked && refuse_q;

  // Wait conditions of a drain
  always_comb begin
    old_pending = 1'b0;
    for (int e = 0; e < OLD_CTX_ENTRIES; e++) begin
      if (old_live[e] && old_slot[e] == slot_q) begin
        old_pending = 1'b1;
      end
    end
    wb_pending = 1'b0;
    for (int e = 0; e < WB_DEPTH; e++) begin
      if (wb_inflight[e] && wb_sa[e] == sa_q) begin
        wb_pending = 1'b1;
      end
    end
  end

  // Decision stage work for each command
  always_comb begin
    op_item = '0;
    op_item.sa = sa_q;
    op_item.tenant = tenant_q;
    op_item.set = set_of(sa_q);
    op_item.desc.slot = slot_q;
    op_item.refuse_blocked = refuse_q;
    case (op_q)
      CACHE_OP_LOCK: op_item.kind = STAGE_LOCK;
      CACHE_OP_INSTALL: op_item.kind = STAGE_INSTALL;
      CACHE_OP_UPDATE: op_item.kind = STAGE_UPDATE;
      CACHE_OP_DELETE: op_item.kind = STAGE_DELETE;
      CACHE_OP_UNLOCK: op_item.kind = STAGE_UNLOCK;
      CACHE_OP_DRAIN: op_item.kind = STAGE_EVICT;
      default: begin
        op_item.kind = STAGE_FLUSH;
        op_item.set = flush_set;
        op_item.mshr = flush_overflow;
        op_item.retry = flush_in_overflow;
        op_item.desc.slot = SLOT_W'(CACHE_LINES) + SLOT_W'(flush_overflow);
      end
    endcase
  end

  assign op_valid = state == CMD_STEP && (op_q != CACHE_OP_UPDATE || old_free);

  // Array access
  assign array_valid = state == CMD_READ || state == CMD_WRITE;
  assign array_write = state == CMD_WRITE;
  assign array_slot = slot_q;
  assign array_data = ctx_q;
  assign read_for_update = op_q == CACHE_OP_UPDATE;

  // Install starts the sequence at one with an empty window, an update clears the lifetime counts
  assign fields_valid = state == CMD_FIELDS;
  assign fields_slot = slot_q;
  assign fields_sa = sa_q;
  assign fields_dir = ctx_q.cfg.dir;
  assign fields_life_only = op_q == CACHE_OP_UPDATE;
  always_comb begin
    fields_data = '0;
    fields_data.tenant = ctx_q.cfg.tenant;
    fields_data.seq = SEQ_W'(1);
    fields_data.limits = ctx_q.limits;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state <= CMD_IDLE;
      op_q <= CACHE_OP_LOCK;
      deleted_q <= 1'b0;
      blocked_q <= 1'b0;
      refuse_q <= 1'b0;
      refused_q <= 1'b0;
      status_q <= STATUS_OK;
      flush_set <= '0;
      flush_overflow <= '0;
      flush_in_overflow <= 1'b0;
      poll <= '0;
      cmd.resp_valid <= 1'b0;
    end else begin
      cmd.resp_valid <= 1'b0;
      case (state)
        CMD_IDLE: begin
          if (cmd.req_valid) begin
            op_q <= cmd.req_op;
            sa_q <= cmd.req_sa;
            tenant_q <= cmd.req_tenant;
            status_q <= STATUS_OK;
            blocked_q <= 1'b0;
            refuse_q <= cmd.req_refuse_blocked;
            refused_q <= 1'b0;
            flush_set <= '0;
            flush_overflow <= '0;
            flush_in_overflow <= 1'b0;
            case (cmd.req_op)
              CACHE_OP_INSTALL: begin
                ctx_q <= cmd.req_ctx;
                state <= CMD_WRITE;
              end
              CACHE_OP_UPDATE: begin
                ctx_q <= cmd.req_ctx;
                state <= CMD_READ;
              end
              CACHE_OP_DRAIN: state <= deleted_q ? CMD_STEP : CMD_DRAIN;
              CACHE_OP_UNLOCK: state <= refused_q ? CMD_RESPOND : CMD_STEP;
              default: state <= CMD_STEP;
            endcase
          end
        end

        // Old context first, for an update
        CMD_READ: begin
          if (array_ready) begin
            state <= CMD_READ_WAIT;
          end
        end
        CMD_READ_WAIT: begin
          if (array_read_valid) begin
            old_ctx <= array_read_data;
            state   <= CMD_STEP;
          end
        end

        CMD_STEP: begin
          if (op_valid && op_ready) begin
            state <= op_q == CACHE_OP_LOCK ? CMD_WAIT_GRANT : CMD_WAIT_STEP;
          end
        end

        CMD_WAIT_GRANT: begin
          if (grant_valid) begin
            slot_q <= grant_slot;
            deleted_q <= 1'b0;
            blocked_q <= grant_blocked;
            refused_q <= refused;
            if (grant_error || refused) begin
              status_q <= STATUS_MEM_ERROR;
            end else if (!grant_rec_valid) begin
              status_q <= STATUS_NO_SA;
            end
            if (refused) begin
              state <= CMD_RESPOND;
            end else if (grant_from_fill) begin
              ctx_q <= grant_ctx;
              state <= CMD_RESPOND;
            end else begin
              state <= CMD_READ;
            end
          end
        end

        CMD_WAIT_STEP: begin
          if (step_done) begin
            case (op_q)
              CACHE_OP_UPDATE: state <= CMD_WRITE;
              CACHE_OP_INSTALL: state <= CMD_FIELDS;
              CACHE_OP_DRAIN: state <= step_more ? CMD_WB_WAIT : CMD_DRAIN;
              CACHE_OP_FLUSH: begin
                if (step_more) begin
                  state <= CMD_STEP;
                end else if (!flush_in_overflow && flush_set != '1) begin
                  flush_set <= flush_set + 1'b1;
                  state <= CMD_STEP;
                end else if (!flush_in_overflow) begin
                  flush_in_overflow <= 1'b1;
                  state <= CMD_STEP;
                end else if (flush_overflow != '1) begin
                  flush_overflow <= flush_overflow + 1'b1;
                  state <= CMD_STEP;
                end else begin
                  state <= CMD_WB_WAIT;
                end
              end
              default: state <= CMD_RESPOND;
            endcase
            if (op_q == CACHE_OP_DELETE) begin
              deleted_q <= 1'b1;
            end
          end
        end

        CMD_WRITE: begin
          if (array_ready) begin
            state <= op_q == CACHE_OP_INSTALL ? CMD_STEP : CMD_FIELDS;
          end
        end

        CMD_FIELDS: begin
          if (fields_done) begin
            state <= CMD_RESPOND;
          end
        end

        // Poll the pin count of a deleted line through the decision stage
        CMD_DRAIN: begin
          poll <= poll + 1'b1;
          if (deleted_q) begin
            if (poll == '1) begin
              state <= CMD_STEP;
            end
          end else if (!old_pending) begin
            state <= CMD_RESPOND;
          end
        end

        CMD_WB_WAIT: begin
          if ((op_q == CACHE_OP_FLUSH && wb_idle) || (op_q != CACHE_OP_FLUSH && !wb_pending)) begin
            deleted_q <= 1'b0;
            state <= CMD_RESPOND;
          end
        end

        CMD_RESPOND: begin
          cmd.resp_valid <= 1'b1;
          state <= CMD_IDLE;
        end

        default: state <= CMD_IDLE;
      endcase

      // Every write-back a command causes is answered before it responds
      if (wb_error && state != CMD_IDLE && state != CMD_RESPOND) begin
        status_q <= STATUS_MEM_ERROR;
      end
      if (state == CMD_READ_WAIT && array_read_valid && !read_for_update) begin
        ctx_q <= array_read_data;
        state <= CMD_RESPOND;
      end
    end
  end

  // Response fields
  always_ff @(posedge clk) begin
    if (state == CMD_RESPOND) begin
      cmd.resp_status <= status_q == STATUS_OK && ctx_q.cfg.tenant != tenant_q &&
          op_q == CACHE_OP_LOCK ? STATUS_OWNERSHIP : status_q;
      cmd.resp_slot <= slot_q;
      cmd.resp_blocked <= blocked_q;
      cmd.resp_ctx <= ctx_q;
    end
  end

endmodule
