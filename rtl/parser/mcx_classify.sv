// Packet classifier

module mcx_classify
  import mcx_pkg::*;
#(
    parameter int unsigned EVENT_DEPTH = 4
) (
    input  logic                  clk,
    input  logic                  rst_n,
           mcx_stored_if.sink     s_stored,
           mcx_tenant_cfg_if.sink s_cfg,
           mcx_desc_if.source     m_desc,
           mcx_event_if.source    m_event,
    output logic                  event_lost
);

  typedef struct packed {
    default_e      default_action;
    sa_t           sa_base;
    logic [SA_W:0] sa_count;
  } tenant_entry_t;

  typedef struct packed {
    action_e      action;
    drop_reason_e drop_reason;
    host_status_e host_status;
  } verdict_t;

  // Tenant defaults and SA ranges
  tenant_entry_t tenants[TENANTS];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int tenant = 0; tenant < TENANTS; tenant++) begin
        tenants[tenant] <= '{default_action: DEFAULT_DROP, sa_base: '0, sa_count: '0};
      end
    end else if (s_cfg.valid) begin
      tenants[s_cfg.tenant] <= '{
          default_action: s_cfg.cfg.default_action,
          sa_base: s_cfg.cfg.sa_base,
          sa_count: s_cfg.cfg.sa_count
      };
    end
  end

  // Input register
  logic          active;
  logic          held_valid;
  stored_pkt_t   held_pkt;
  // verilator lint_off UNUSEDSIGNAL
  // Only the fields a descriptor carries are read
  parse_result_t held_result;
  // verilator lint_on UNUSEDSIGNAL
  logic          desc_ready;
  logic          advance;

  assign advance = held_valid && desc_ready;
  assign s_stored.ready = active && (!held_valid || advance);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      active <= 1'b0;
      held_valid <= 1'b0;
    end else begin
      active <= 1'b1;
      if (s_stored.ready) begin
        held_valid <= s_stored.valid;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (s_stored.valid && s_stored.ready) begin
      held_pkt <= s_stored.pkt;
      held_result <= s_stored.result;
    end
  end

  // Tenant default for a given status
  function automatic verdict_t take_default(input default_e default_action,
                                            input host_status_e status);
    verdict_t verdict;
    case (default_action)
      DEFAULT_BYPASS:
      verdict = '{
          action: ACTION_BYPASS,
          drop_reason: DROP_NONE,
          host_status: HOST_STATUS_BYPASS
      };
      DEFAULT_EXCEPTION:
      verdict = '{action: ACTION_EXCEPTION, drop_reason: DROP_NONE, host_status: status};
      default:
      verdict = '{
          action: ACTION_DROP,
          drop_reason: DROP_DEFAULT,
          host_status: HOST_STATUS_BYPASS
      };
    endcase
    return verdict;
  endfunction

  // Decide the action
  tenant_entry_t          entry;
  logic          [SA_W:0] sa_offset;
  logic                   sa_in_range;
  logic                   null_sa;
  verdict_t               verdict;

  assign entry = tenants[held_pkt.tenant];
  assign sa_offset = {1'b0, held_pkt.sa} - {1'b0, entry.sa_base};
  assign sa_in_range = !sa_offset[SA_W] && sa_offset < entry.sa_count;
  assign null_sa = held_result.reason == INGRESS_OK && held_pkt.dir == DIR_OUT &&
      held_pkt.policy == POLICY_APPLY && !held_pkt.sa_valid;

  always_comb begin
    verdict = '{
        action: ACTION_APPLY,
        drop_reason: DROP_NONE,
        host_status: HOST_STATUS_DECRYPTED
    };
    if (held_result.reason != INGRESS_OK) begin
      // The writer drops these, so one getting here is dropped without a drop reason of its own
      verdict = '{
          action: ACTION_DROP,
          drop_reason: DROP_POLICY,
          host_status: HOST_STATUS_BYPASS
      };
    end else if (held_pkt.dir == DIR_OUT) begin
      if (held_pkt.policy == POLICY_BYPASS) begin
        verdict = '{
            action: ACTION_BYPASS,
            drop_reason: DROP_NONE,
            host_status: HOST_STATUS_BYPASS
        };
      end else if (held_pkt.policy != POLICY_APPLY) begin
        verdict = '{
            action: ACTION_DROP,
            drop_reason: DROP_POLICY,
            host_status: HOST_STATUS_BYPASS
        };
      end else if (!held_pkt.sa_valid) begin
        verdict = take_default(entry.default_action, HOST_STATUS_EXC_NULL_SA);
      end else if (held_result.l3 == L3_NONE) begin
        verdict = take_default(entry.default_action, HOST_STATUS_EXC_OUTBOUND);
      end else if (!sa_in_range) begin
        verdict = '{
            action: ACTION_DROP,
            drop_reason: DROP_OWNERSHIP,
            host_status: HOST_STATUS_BYPASS
        };
      end
    end else if (!held_result.esp) begin
      verdict = take_default(entry.default_action,
                             held_result.ike ? HOST_STATUS_EXC_IKE : HOST_STATUS_EXC_NON_ESP);
    end
  end

  // Descriptor
  pkt_desc_t desc;
  logic      padded;

  assign padded = held_result.ip_end < held_pkt.length;

  always_comb begin
    desc = '0;
    desc.pkt = held_pkt;
    // Cut Ethernet padding off packets bound for a lane, which would otherwise encrypt it or read
    // it as the ICV. Bypass and exception frames leave with every byte they came with, and so does
    // a fragment that dispatch finds under a transport SA, which keeps its frame length for that.
    if (verdict.action == ACTION_APPLY && padded) begin
      desc.pkt.length = held_result.ip_end;
    end
    desc.action = verdict.action;
    desc.drop_reason = verdict.drop_reason;
    desc.host_status = verdict.host_status;
    desc.l3 = held_result.l3;
    desc.l3_offset = held_result.l3_offset;
    desc.l4_offset = held_result.l4_offset;
    desc.esp_offset = held_result.esp_offset;
    desc.payload_offset = held_result.payload_offset;
    desc.insert_offset = held_result.insert_offset;
    desc.next_header_offset = held_result.next_header_offset;
    desc.udp_encap = held_result.udp_encap;
    desc.fragment = held_result.fragment;
    desc.route_unread = held_result.route_unread;
    desc.dst_adjust = held_result.dst_adjust;
    desc.tenant_default = entry.default_action;
    desc.frame_length = held_pkt.length;
    desc.spi = held_result.spi;
    desc.seq_low = held_result.seq_low;
    desc.iv = held_result.iv;
    desc.dst_addr = held_result.dst_addr;
    desc.dscp = held_result.dscp;
    desc.ecn = held_result.ecn;
    desc.ttl = held_result.ttl;
  end

  mcx_reg_slice #(
      .WIDTH($bits(pkt_desc_t))
  ) u_desc_slice (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(held_valid),
      .in_ready(desc_ready),
      .in_data(desc),
      .out_valid(m_desc.valid),
      .out_ready(m_desc.ready),
      .out_data(m_desc.desc)
  );

  // Null SA events never stall packets: a full queue drops the event and reports it
  event_t event_record;
  logic event_push;
  logic event_room;
  // verilator lint_off UNUSEDSIGNAL
  // Read only by the bound checker
  logic [$clog2(EVENT_DEPTH+1)-1:0] event_count;
  // verilator lint_on UNUSEDSIGNAL

  always_comb begin
    event_record = '0;
    event_record.kind = EVT_NULL_SA;
    event_record.tenant = held_pkt.tenant;
    event_record.l4_proto = held_result.l4_proto;
    event_record.src_port = held_result.src_port;
    event_record.dst_port = held_result.dst_port;
    event_record.src_addr = held_result.src_addr;
    event_record.dst_addr = held_result.dst_addr;
    event_record.reason = DROP_NONE;
  end

  assign event_push = advance && null_sa;

  mcx_fifo #(
      .WIDTH($bits(event_t)),
      .DEPTH(EVENT_DEPTH)
  ) u_event_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(event_push),
      .in_ready(event_room),
      .in_data(event_record),
      .out_valid(m_event.valid),
      .out_ready(m_event.ready),
      .out_data(m_event.evt),
      .count(event_count)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      event_lost <= 1'b0;
    end else begin
      event_lost <= event_push && !event_room;
    end
  end

endmodule
