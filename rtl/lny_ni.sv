// Network interface between the tile's AXI4 ports and its router
//
// The subordinate side turns core reads, writes and atomics into request
// packets and returns their responses in AXI order through the tag tables
// and the reorder buffer. The manager side performs requests from the
// network on tile SRAM. This level holds the per-VC ejection buffer, the
// injection arbiter with its credit counters, the epoch hold and quiet drain
// of requests, the start wait after reset, the age limits of stamped packets,
// the timeout sweep and the event output.


module lny_ni
  import lny_pkg::*;
#(
    parameter type axi_req_t = lny_pkg::axi_req_t,
    parameter type axi_rsp_t = lny_pkg::axi_rsp_t,
    parameter type reg_req_t = lny_pkg::reg_req_t,
    parameter type reg_rsp_t = lny_pkg::reg_rsp_t
) (
    input  logic                         clk_i,
    input  logic                         rst_ni,
    input  tile_xy_t                     tile_xy_i,
    input  tile_xy_t                     mesh_max_i,
    // AXI4 subordinate port from the core
    input  axi_req_t                     core_req_i,
    output axi_rsp_t                     core_rsp_o,
    // AXI4 manager port into tile SRAM
    output axi_req_t                     mem_req_o,
    input  axi_rsp_t                     mem_rsp_i,
    // Router local port
    output logic                         inject_valid_o,
    output flit_t                        inject_flit_o,
    input  credit_t                      inject_credit_i,
    input  vc_occupancy_t                inject_reserve_i,
    input  logic                         eject_valid_i,
    input  flit_t                        eject_flit_i,
    output credit_t                      eject_credit_o,
    input  logic                         guard_error_valid_i,
    input  head_t                        guard_error_head_i,
    output logic                         guard_error_ready_o,
    // Time base
    input  logic                         epoch_i,
    input  logic                         old_bank_released_i,
    input  logic          [TimeBits-1:0] time_i,
    input  logic                         time_valid_i,
    input  logic                         time_load_i,
    // Scheduled stream of the core
    input  logic                         sched_tx_valid_i,
    input  sched_tx_t                    sched_tx_i,
    output logic                         sched_tx_ready_o,
    output logic                         sched_rx_valid_o,
    output sched_rx_t                    sched_rx_o,
    input  logic                         sched_rx_ready_i,
    output logic                         sched_injected_o,
    output logic                         sched_late_o,
    output logic                         sched_delivered_o,
    // Configuration
    input  reg_req_t                     reg_req_i,
    output reg_rsp_t                     reg_rsp_o,
    output log_event_t                   event_o
);

  localparam int Tags = ReadTags;
  localparam int ReqVcs = VcsPerClass;
  localparam int RspVcs = VcsPerClass;
  localparam int TimeoutBits = 25;
  localparam int SettleBits = 16;
  localparam int SharedBits = 7;
  localparam int CountBits = $clog2(Tags + 1);
  localparam int ReadInfoBits = $bits(tile_xy_t) + 1 + TagBits + 8;
  localparam int WriteInfoBits = $bits(tile_xy_t);
  localparam int RobAddrBits = TagBits + LenBits;
  localparam int PendingBits = $clog2(NiEjectDepth + NiEscapeSpare + 1);
  localparam int CreditBits = $clog2(2 * NiEjectDepth + 1);

  typedef logic [TagBits-1:0] tag_t;
  typedef logic [GenBits-1:0] gen_t;

  typedef struct packed {
    tile_xy_t   dst;
    logic       atomic;
    tag_t       write_tag;
    logic [7:0] len;
  } read_info_t;

  // Ready signals stay low in reset and in the first cycle after it
  logic active_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) active_q <= 1'b0;
    else active_q <= 1'b1;
  end

  // The epoch is taken through a flop because it reaches the ordered hold,
  // the injection choice and its credit update in one cycle otherwise
  logic epoch_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) epoch_q <= 1'b0;
    else epoch_q <= epoch_i;
  end

  // The mesh size is static, so a flop keeps the port delay off the
  // address check of the AR and AW stages
  tile_xy_t mesh_max_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) mesh_max_q <= '0;
    else mesh_max_q <= mesh_max_i;
  end

  // Settings and free-running time
  logic [TimeoutBits-2:0] timeout;
  logic [ SettleBits-1:0] settle;
  logic [ SharedBits-1:0] inject_shared;
  logic                   quiet;
  logic [TimeoutBits-1:0] now_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) now_q <= '0;
    else now_q <= now_q + 1'b1;
  end

  // Stamps and age limits from the time base. A response is stale at an
  // age of TIMEOUT, and a request from the network at TIMEOUT - AgeMargin,
  // so it is performed before its source can time it out or never. The
  // bases are the registered time minus the limit. The subtract is split
  // in halves over two cycles, because a 32-bit carry chain does not fit
  // one, and the limits are kept two short to make up for it.
  localparam int AgeMargin = 64;
  localparam int HalfBits = IssueBits / 2;

  typedef logic [HalfBits-1:0] half_t;

  issue_t              now_stamp_q;
  logic                time_valid_q;
  logic                age_check_q;
  issue_t              request_limit_q;
  issue_t              response_limit_q;
  logic   [HalfBits:0] request_low_q;
  logic   [HalfBits:0] response_low_q;
  half_t               now_high_q;
  issue_t              response_base_q;
  issue_t              request_base_q;
  logic                core_active;
  logic                net_active;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      now_stamp_q      <= '0;
      time_valid_q     <= 1'b0;
      age_check_q      <= 1'b0;
      request_limit_q  <= '0;
      response_limit_q <= '0;
      request_low_q    <= '0;
      response_low_q   <= '0;
      now_high_q       <= '0;
      response_base_q  <= '0;
      request_base_q   <= '0;
    end else begin
      now_stamp_q <= time_i[IssueBits-1:0];
      time_valid_q <= time_valid_i;
      age_check_q <= timeout != '0;
      request_limit_q <= issue_t'(timeout) - issue_t'(AgeMargin + 2);
      response_limit_q <= issue_t'(timeout) - issue_t'(2);

      // Low halves and their borrows, then the high halves
      request_low_q <= {1'b0, now_stamp_q[HalfBits-1:0]} - {1'b0, request_limit_q[HalfBits-1:0]};
      response_low_q <= {1'b0, now_stamp_q[HalfBits-1:0]} - {1'b0, response_limit_q[HalfBits-1:0]};
      now_high_q <= now_stamp_q[IssueBits-1:HalfBits];
      request_base_q <= {
        now_high_q - request_limit_q[IssueBits-1:HalfBits] - half_t'(request_low_q[HalfBits]),
        request_low_q[HalfBits-1:0]
      };
      response_base_q <= {
        now_high_q - response_limit_q[IssueBits-1:HalfBits] - half_t'(response_low_q[HalfBits]),
        response_low_q[HalfBits-1:0]
      };
    end
  end

  // Neither side takes a request until the time is valid. The core side
  // then waits one TIMEOUT more, so every request sent before a reset of
  // this tile has been performed or will be discarded before a new one
  // can overtake it. The wait counts from the unregistered valid, which
  // keeps it at nothing for a TIMEOUT of 0.
  logic [TimeoutBits-2:0] start_count_q;
  logic                   start_wait_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      start_count_q <= '0;
      start_wait_q  <= 1'b1;
    end else if (time_valid_i && start_wait_q) begin
      if (start_count_q >= timeout) start_wait_q <= 1'b0;
      else start_count_q <= start_count_q + 1'b1;
    end
  end

  assign core_active = active_q && time_valid_q && !start_wait_q;
  assign net_active  = active_q && time_valid_q;

  // ---------------------------------------------------------------------
  // Ejection buffer and credit return
  // ---------------------------------------------------------------------

  logic [VcCount-1:0] eject_empty;
  logic [VcCount-1:0] eject_full;
  logic [VcCount-1:0] eject_pop;
  logic sched_eject_pop;
  logic sched_valid;
  flit_t sched_flit;
  logic sched_pop;
  flit_t [VcCount-1:0] eject_head;
  logic [VcCount-1:0][PendingBits-1:0] eject_count;

  for (genvar vc = 0; vc < VcCount; vc++) begin : g_eject
    if (vc == int'(VcSched)) begin : g_sched
      // Scheduled flits have their own buffer in lny_ni_sched
      assign eject_empty[vc] = 1'b1;
      assign eject_full[vc]  = 1'b0;
      assign eject_head[vc]  = '0;
      assign eject_count[vc] = '0;
    end else begin : g_fifo
      lny_fifo #(
          .Depth ((vc == int'(VcReqEscape)) ? NiEjectDepth + NiEscapeSpare : NiEjectDepth),
          .data_t(flit_t)
      ) u_buffer (
          .clk_i  (clk_i),
          .rst_ni (rst_ni),
          .push_i (eject_valid_i && eject_flit_i.vc == vc_t'(vc)),
          .data_i (eject_flit_i),
          .full_o (eject_full[vc]),
          .pop_i  (eject_pop[vc]),
          .data_o (eject_head[vc]),
          .empty_o(eject_empty[vc]),
          .count_o(eject_count[vc])
      );
    end
  end

  logic [VcCount-1:0][CreditBits-1:0] pending_q;
  logic [VcCount-1:0] pending_any;
  logic [VcCount-1:0] credit_grant;
  logic credit_granted;
  credit_t eject_credit_q;
  vc_t credit_vc;

  for (genvar vc = 0; vc < VcCount; vc++) begin : g_pending
    assign pending_any[vc] = pending_q[vc] != '0;
  end

  // Early credits of the request escape VC. While fewer than NiEscapeSpare
  // of its buffered flits have had their credit returned, an arriving flit
  // has its credit returned in the next cycle, which cuts the VC's loop
  // from six cycles to four. A flit that leaves while some are counted
  // owes no credit of its own, so every flit is credited once and never
  // before it arrives. The buffer's extra slots hold the flits credited
  // ahead.
  localparam int EarlyBits = $clog2(NiEscapeSpare + 1);

  logic [EarlyBits-1:0] early_q;
  logic early_credit;
  logic early_direct;
  logic early_pop;
  logic [VcCount-1:0][1:0] owed;

  assign early_credit = eject_valid_i && eject_flit_i.vc == VcReqEscape &&
      int'(early_q) < NiEscapeSpare;
  assign early_direct = early_credit && !(|pending_any);
  assign early_pop = eject_pop[VcReqEscape] && early_q != '0;

  // Credits owed from this cycle. An early credit that cannot go out at
  // once, because others are owed, joins them.
  always_comb begin
    for (int vc = 0; vc < VcCount; vc++) owed[vc] = 2'(eject_pop[vc]);
    owed[VcReqEscape] = 2'(eject_pop[VcReqEscape] && !early_pop) +
        2'(early_credit && !early_direct);
  end

  // The scheduled VC's credit goes first, because the bypass to L has only
  // NiEjectDepth flits outstanding and a credit held back by the other VCs
  // demotes the next scheduled flit
  lny_rr_arb #(
      .Count(VcCount)
  ) u_credit_arb (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .request_i (pending_any),
      .priority_i(VcCount'(1) << VcSched),
      .advance_i (1'b1),
      .grant_o   (credit_grant),
      .granted_o (credit_granted)
  );

  always_comb begin
    credit_vc = '0;
    for (int vc = 0; vc < VcCount; vc++) begin
      if (credit_grant[vc]) credit_vc |= vc_t'(vc);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pending_q      <= '0;
      early_q        <= '0;
      eject_credit_q <= '{valid: 1'b0, vc: VcNone};
    end else begin
      for (int vc = 0; vc < VcCount; vc++) begin
        pending_q[vc] <= pending_q[vc] + CreditBits'(owed[vc]) - CreditBits'(credit_grant[vc]);
      end
      early_q <= early_q + EarlyBits'(early_credit) - EarlyBits'(early_pop);

      eject_credit_q.valid <= credit_granted || early_direct;
      eject_credit_q.vc    <= credit_granted ? credit_vc : early_direct ? VcReqEscape : VcNone;
    end
  end

  assign eject_credit_o = eject_credit_q;

  // ---------------------------------------------------------------------
  // Units
  // ---------------------------------------------------------------------

  // Read tags
  logic                                             read_alloc;
  logic      [       IdBits-1:0]                    read_alloc_id;
  logic      [ ReadInfoBits-1:0]                    read_alloc_info;
  logic                                             read_alloc_ready;
  tag_t                                             read_alloc_tag;
  gen_t                                             read_alloc_gen;
  logic                                             read_inject;
  logic      [              2:0]                    read_complete;
  logic      [              2:0][      TagBits-1:0] read_complete_tag;
  axi_resp_e [              2:0]                    read_complete_resp;
  logic      [         Tags-1:0]                    read_waiting;
  gen_t      [         Tags-1:0]                    read_gen;
  issue_t    [         Tags-1:0]                    read_stamp;
  logic      [         Tags-1:0]                    read_hold;
  logic      [         Tags-1:0]                    read_hold_rx;
  logic      [         Tags-1:0]                    read_hold_stream;
  logic                                             read_stream_valid;
  tag_t                                             read_stream_tag;
  logic      [       IdBits-1:0]                    read_stream_id;
  axi_resp_e                                        read_stream_resp;
  logic      [ ReadInfoBits-1:0]                    read_stream_info;
  logic                                             read_take;
  logic                                             read_sweep;
  logic                                             read_timeout;
  logic                                             read_timeout_epoch;
  logic                                             read_timeout_was_ordered;
  logic      [ ReadInfoBits-1:0]                    read_timeout_info;
  logic      [    CountBits-1:0]                    read_in_use;
  logic      [         Tags-1:0][ ReadInfoBits-1:0] read_infos;
  logic                                             read_alloc_network;
  logic      [  TimeoutBits-1:0]                    read_alloc_start;
  issue_t                                           read_alloc_stamp;

  // Write tags
  logic                                             write_alloc;
  logic      [       IdBits-1:0]                    write_alloc_id;
  logic      [WriteInfoBits-1:0]                    write_alloc_info;
  logic                                             write_alloc_ready;
  tag_t                                             write_alloc_tag;
  gen_t                                             write_alloc_gen;
  logic                                             write_inject;
  logic      [              2:0]                    write_complete;
  logic      [              2:0][      TagBits-1:0] write_complete_tag;
  axi_resp_e [              2:0]                    write_complete_resp;
  logic      [         Tags-1:0]                    write_waiting;
  gen_t      [         Tags-1:0]                    write_gen;
  issue_t    [         Tags-1:0]                    write_stamp;
  logic                                             write_stream_valid;
  // The B queue needs neither the tag nor the destination
  // verilator lint_off UNUSEDSIGNAL
  tag_t                                             write_stream_tag;
  logic      [       IdBits-1:0]                    write_stream_id;
  axi_resp_e                                        write_stream_resp;
  logic      [WriteInfoBits-1:0]                    write_stream_info;
  // verilator lint_on UNUSEDSIGNAL
  logic                                             write_take;
  logic                                             write_sweep;
  logic                                             write_timeout;
  logic                                             write_timeout_epoch;
  logic                                             write_timeout_was_ordered;
  logic      [WriteInfoBits-1:0]                    write_timeout_info;
  logic      [    CountBits-1:0]                    write_in_use;
  logic                                             write_alloc_network;
  logic      [  TimeoutBits-1:0]                    write_alloc_start;
  issue_t                                           write_alloc_stamp;
  logic      [         Tags-1:0]                    write_done;
  logic      [         Tags-1:0][       IdBits-1:0] write_ids;
  logic      [         Tags-1:0][WriteInfoBits-1:0] write_infos;
  tile_xy_t  [         Tags-1:0]                    write_dsts;
  logic      [    2**IdBits-1:0]                    write_id_live;

  // Injection head
  tag_t                                             inject_tag;
  logic                                             inject_ordered;
  logic                                             inject_epoch;

  lny_ni_tags #(
      .Tags         (Tags),
      .InfoBits     (ReadInfoBits),
      .CompletePorts(3),
      .TimeoutBits  (TimeoutBits)
  ) u_read_tags (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .alloc_i          (read_alloc),
      .alloc_id_i       (read_alloc_id),
      .alloc_info_i     (read_alloc_info),
      .alloc_network_i  (read_alloc_network),
      .alloc_start_i    (read_alloc_start),
      .alloc_stamp_i    (read_alloc_stamp),
      .alloc_ready_o    (read_alloc_ready),
      .alloc_tag_o      (read_alloc_tag),
      .alloc_gen_o      (read_alloc_gen),
      .inject_i         (read_inject),
      .inject_tag_i     (inject_tag),
      .inject_epoch_i   (inject_epoch),
      .inject_ordered_i (inject_ordered),
      .complete_i       (read_complete),
      .complete_tag_i   (read_complete_tag),
      .complete_resp_i  (read_complete_resp),
      .waiting_o        (read_waiting),
      .done_o           (),
      .id_o             (),
      .info_o           (read_infos),
      .id_live_o        (),
      .gen_o            (read_gen),
      .stamp_o          (read_stamp),
      .hold_i           (read_hold),
      .stream_valid_o   (read_stream_valid),
      .stream_tag_o     (read_stream_tag),
      .stream_id_o      (read_stream_id),
      .stream_resp_o    (read_stream_resp),
      .stream_info_o    (read_stream_info),
      .take_i           (read_take),
      .sweep_i          (read_sweep),
      .now_i            (now_q),
      .timeout_i        (timeout),
      .timeout_o        (read_timeout),
      .timeout_epoch_o  (read_timeout_epoch),
      .timeout_ordered_o(read_timeout_was_ordered),
      .timeout_info_o   (read_timeout_info),
      .in_use_o         (read_in_use)
  );

  lny_ni_tags #(
      .Tags         (Tags),
      .InfoBits     (WriteInfoBits),
      .CompletePorts(3),
      .TimeoutBits  (TimeoutBits)
  ) u_write_tags (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .alloc_i          (write_alloc),
      .alloc_id_i       (write_alloc_id),
      .alloc_info_i     (write_alloc_info),
      .alloc_network_i  (write_alloc_network),
      .alloc_start_i    (write_alloc_start),
      .alloc_stamp_i    (write_alloc_stamp),
      .alloc_ready_o    (write_alloc_ready),
      .alloc_tag_o      (write_alloc_tag),
      .alloc_gen_o      (write_alloc_gen),
      .inject_i         (write_inject),
      .inject_tag_i     (inject_tag),
      .inject_epoch_i   (inject_epoch),
      .inject_ordered_i (inject_ordered),
      .complete_i       (write_complete),
      .complete_tag_i   (write_complete_tag),
      .complete_resp_i  (write_complete_resp),
      .waiting_o        (write_waiting),
      .done_o           (write_done),
      .id_o             (write_ids),
      .info_o           (write_infos),
      .id_live_o        (write_id_live),
      .gen_o            (write_gen),
      .stamp_o          (write_stamp),
      .hold_i           ('0),
      .stream_valid_o   (write_stream_valid),
      .stream_tag_o     (write_stream_tag),
      .stream_id_o      (write_stream_id),
      .stream_resp_o    (write_stream_resp),
      .stream_info_o    (write_stream_info),
      .take_i           (write_take),
      .sweep_i          (write_sweep),
      .now_i            (now_q),
      .timeout_i        (timeout),
      .timeout_o        (write_timeout),
      .timeout_epoch_o  (write_timeout_epoch),
      .timeout_ordered_o(write_timeout_was_ordered),
      .timeout_info_o   (write_timeout_info),
      .in_use_o         (write_in_use)
  );

  assign read_hold = read_hold_rx | read_hold_stream;

  for (genvar tag = 0; tag < Tags; tag++) begin : g_write_dst
    assign write_dsts[tag] = tile_xy_t'(write_infos[tag]);
  end

  // Quiet commit. From the epoch change until the old bank is released no
  // AR or AW is taken, so every request in the network has the old epoch
  // and old and new escape routes never meet.
  logic drain_pending_q;
  logic quiet_hold;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) drain_pending_q <= 1'b0;
    else if (epoch_i != epoch_q) drain_pending_q <= 1'b1;
    else if (old_bank_released_i) drain_pending_q <= 1'b0;
  end

  assign quiet_hold = quiet && drain_pending_q;

  // Atomics answered for ordering, by their response packet or their
  // read tag's timeout. The write tag comes from the read tag's info a
  // cycle later, when nothing can have reused that read tag yet.
  logic             answer_rx_q;
  tag_t             answer_rx_tag_q;
  logic             answer_timeout_q;
  tag_t             answer_timeout_tag_q;
  // verilator lint_off UNUSEDSIGNAL
  read_info_t       answer_rx_fields;
  read_info_t       answer_timeout_fields;
  // verilator lint_on UNUSEDSIGNAL
  logic       [1:0] write_answered;
  tag_t       [1:0] write_answered_tag;

  assign answer_timeout_fields = read_info_t'(read_timeout_info);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      answer_rx_q          <= 1'b0;
      answer_rx_tag_q      <= '0;
      answer_timeout_q     <= 1'b0;
      answer_timeout_tag_q <= '0;
    end else begin
      answer_rx_q      <= read_complete[0];
      answer_timeout_q <= read_timeout && answer_timeout_fields.atomic;
      if (read_complete[0]) answer_rx_tag_q <= read_complete_tag[0];
      if (read_timeout) answer_timeout_tag_q <= answer_timeout_fields.write_tag;
    end
  end

  assign answer_rx_fields      = read_info_t'(read_infos[answer_rx_tag_q]);
  assign write_answered[0]     = answer_rx_q && answer_rx_fields.atomic;
  assign write_answered_tag[0] = answer_rx_fields.write_tag;
  assign write_answered[1]     = answer_timeout_q;
  assign write_answered_tag[1] = answer_timeout_tag_q;

  // Request side
  logic read_valid;
  head_t read_head;
  logic read_pop;
  logic write_valid;
  logic write_sent;
  flit_t write_flit;
  logic write_pop;
  logic [1:0] ordered_open;
  logic [1:0][CountBits-1:0] ordered_count;
  logic parked;

  lny_ni_req u_req (
      .clk_i                (clk_i),
      .rst_ni               (rst_ni),
      .active_i             (core_active),
      .quiet_hold_i         (quiet_hold),
      .tile_xy_i            (tile_xy_i),
      .mesh_max_i           (mesh_max_q),
      .epoch_i              (epoch_q),
      .now_i                (now_q),
      .stamp_i              (now_stamp_q),
      .ar_valid_i           (core_req_i.ar_valid),
      .ar_i                 (core_req_i.ar),
      .ar_ready_o           (core_rsp_o.ar_ready),
      .aw_valid_i           (core_req_i.aw_valid),
      .aw_i                 (core_req_i.aw),
      .aw_ready_o           (core_rsp_o.aw_ready),
      .w_valid_i            (core_req_i.w_valid),
      .w_i                  (core_req_i.w),
      .w_ready_o            (core_rsp_o.w_ready),
      .read_alloc_o         (read_alloc),
      .read_alloc_id_o      (read_alloc_id),
      .read_alloc_info_o    (read_alloc_info),
      .read_alloc_network_o (read_alloc_network),
      .read_alloc_start_o   (read_alloc_start),
      .read_alloc_stamp_o   (read_alloc_stamp),
      .read_alloc_ready_i   (read_alloc_ready),
      .read_tag_i           (read_alloc_tag),
      .read_gen_i           (read_alloc_gen),
      .read_in_use_i        (read_in_use),
      .read_complete_o      (read_complete[2:1]),
      .read_complete_tag_o  (read_complete_tag[2:1]),
      .read_complete_resp_o (read_complete_resp[2:1]),
      .write_alloc_o        (write_alloc),
      .write_alloc_id_o     (write_alloc_id),
      .write_alloc_info_o   (write_alloc_info),
      .write_alloc_network_o(write_alloc_network),
      .write_alloc_start_o  (write_alloc_start),
      .write_alloc_stamp_o  (write_alloc_stamp),
      .write_alloc_ready_i  (write_alloc_ready),
      .write_tag_i          (write_alloc_tag),
      .write_gen_i          (write_alloc_gen),
      .write_in_use_i       (write_in_use),
      .write_complete_o     (write_complete[1]),
      .write_complete_tag_o (write_complete_tag[1]),
      .write_complete_resp_o(write_complete_resp[1]),
      .write_done_i         (write_done),
      .write_ids_i          (write_ids),
      .write_dsts_i         (write_dsts),
      .write_id_live_i      (write_id_live),
      .write_answered_i     (write_answered),
      .write_answered_tag_i (write_answered_tag),
      .read_valid_o         (read_valid),
      .read_head_o          (read_head),
      .read_pop_i           (read_pop),
      .write_valid_o        (write_valid),
      .write_flit_o         (write_flit),
      .write_pop_i          (write_pop),
      .write_sent_i         (write_sent),
      .ordered_open_o       (ordered_open),
      .ordered_count_o      (ordered_count),
      .parked_o             (parked)
  );

  // Response receiver
  logic rob_write;
  logic [RobAddrBits-1:0] rob_address;
  data_t rob_data;
  logic error_in;
  logic stale_response;
  head_base_t stale_response_head;
  logic [RspVcs-1:0] rsp_vc_valid;
  flit_t [RspVcs-1:0] rsp_vc_flit;
  logic [RspVcs-1:0] rsp_vc_pop;

  for (genvar index = 0; index < RspVcs; index++) begin : g_rsp_vc
    assign rsp_vc_valid[index] = !eject_empty[int'(VcRspBase)+index];
    assign rsp_vc_flit[index]  = eject_head[int'(VcRspBase)+index];
  end

  lny_ni_rx #(
      .Tags  (Tags),
      .RspVcs(RspVcs)
  ) u_rx (
      .clk_i                (clk_i),
      .rst_ni               (rst_ni),
      .valid_i              (rsp_vc_valid),
      .flit_i               (rsp_vc_flit),
      .pop_o                (rsp_vc_pop),
      .read_waiting_i       (read_waiting),
      .read_gen_i           (read_gen),
      .write_waiting_i      (write_waiting),
      .write_gen_i          (write_gen),
      .read_stamp_i         (read_stamp),
      .write_stamp_i        (write_stamp),
      .read_inject_i        (read_inject),
      .write_inject_i       (write_inject),
      .inject_tag_i         (inject_tag),
      .age_check_i          (age_check_q),
      .age_base_i           (response_base_q),
      .read_complete_o      (read_complete[0]),
      .read_complete_tag_o  (read_complete_tag[0]),
      .read_complete_resp_o (read_complete_resp[0]),
      .write_complete_o     (write_complete[0]),
      .write_complete_tag_o (write_complete_tag[0]),
      .write_complete_resp_o(write_complete_resp[0]),
      .read_hold_o          (read_hold_rx),
      .error_o              (error_in),
      .stale_o              (stale_response),
      .stale_head_o         (stale_response_head),
      .rob_write_o          (rob_write),
      .rob_address_o        (rob_address),
      .rob_data_o           (rob_data)
  );

  // Core responses
  lny_ni_resp #(
      .Tags(Tags)
  ) u_resp (
      .clk_i                (clk_i),
      .rst_ni               (rst_ni),
      .rob_write_i          (rob_write),
      .rob_address_i        (rob_address),
      .rob_data_i           (rob_data),
      .read_valid_i         (read_stream_valid),
      .read_tag_i           (read_stream_tag),
      .read_id_i            (read_stream_id),
      .read_resp_i          (read_stream_resp),
      .read_info_i          (read_stream_info),
      .read_take_o          (read_take),
      .read_hold_o          (read_hold_stream),
      .write_complete_o     (write_complete[2]),
      .write_complete_tag_o (write_complete_tag[2]),
      .write_complete_resp_o(write_complete_resp[2]),
      .write_valid_i        (write_stream_valid),
      .write_id_i           (write_stream_id),
      .write_resp_i         (write_stream_resp),
      .write_take_o         (write_take),
      .r_valid_o            (core_rsp_o.r_valid),
      .r_o                  (core_rsp_o.r),
      .r_ready_i            (core_req_i.r_ready),
      .b_valid_o            (core_rsp_o.b_valid),
      .b_o                  (core_rsp_o.b),
      .b_ready_i            (core_req_i.b_ready)
  );

  // Manager side
  logic [ReqVcs-1:0] req_vc_valid;
  flit_t [ReqVcs-1:0] req_vc_flit;
  logic [ReqVcs-1:0] req_vc_pop;
  logic rsp_valid;
  flit_t rsp_flit;
  logic rsp_pop;
  logic poison_valid;
  head_base_t poison_head;
  vc_t poison_vc;
  logic poison_ready;
  logic error_out;
  logic stale_request;
  head_base_t stale_request_head;

  for (genvar index = 0; index < ReqVcs; index++) begin : g_req_vc
    assign req_vc_valid[index] = !eject_empty[index];
    assign req_vc_flit[index]  = eject_head[index];
  end

  always_comb begin
    eject_pop[VcCount-1:0] = '0;
    for (int index = 0; index < ReqVcs; index++) eject_pop[index] = req_vc_pop[index];
    for (int index = 0; index < RspVcs; index++) begin
      eject_pop[int'(VcRspBase)+index] = rsp_vc_pop[index];
    end
    eject_pop[VcSched] = sched_eject_pop;
  end

  lny_ni_mgr #(
      .ReqVcs(ReqVcs)
  ) u_mgr (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .active_i      (net_active),
      .tile_xy_i     (tile_xy_i),
      .age_check_i   (age_check_q),
      .age_base_i    (request_base_q),
      .stale_valid_o (stale_request),
      .stale_head_o  (stale_request_head),
      .valid_i       (req_vc_valid),
      .flit_i        (req_vc_flit),
      .pop_o         (req_vc_pop),
      .mem_aw_valid_o(mem_req_o.aw_valid),
      .mem_aw_o      (mem_req_o.aw),
      .mem_aw_ready_i(mem_rsp_i.aw_ready),
      .mem_w_valid_o (mem_req_o.w_valid),
      .mem_w_o       (mem_req_o.w),
      .mem_w_ready_i (mem_rsp_i.w_ready),
      .mem_b_valid_i (mem_rsp_i.b_valid),
      .mem_b_i       (mem_rsp_i.b),
      .mem_b_ready_o (mem_req_o.b_ready),
      .mem_ar_valid_o(mem_req_o.ar_valid),
      .mem_ar_o      (mem_req_o.ar),
      .mem_ar_ready_i(mem_rsp_i.ar_ready),
      .mem_r_valid_i (mem_rsp_i.r_valid),
      .mem_r_i       (mem_rsp_i.r),
      .mem_r_ready_o (mem_req_o.r_ready),
      .guard_valid_i (guard_error_valid_i),
      .guard_head_i  (guard_error_head_i),
      .guard_ready_o (guard_error_ready_o),
      .rsp_valid_o   (rsp_valid),
      .rsp_flit_o    (rsp_flit),
      .rsp_pop_i     (rsp_pop),
      .poison_valid_o(poison_valid),
      .poison_head_o (poison_head),
      .poison_vc_o   (poison_vc),
      .poison_ready_i(poison_ready),
      .error_sent_o  (error_out)
  );

  // ---------------------------------------------------------------------
  // Epoch hold of ordered requests
  // ---------------------------------------------------------------------

  logic [1:0] stale_q;
  logic [SettleBits-1:0] settle_count_q;
  logic [1:0] ordered_hold;
  logic settle_running;
  logic read_timeout_ordered;
  // verilator lint_off UNUSEDSIGNAL
  read_info_t read_timeout_fields;
  // verilator lint_on UNUSEDSIGNAL

  // The ordering decision counts the outstanding ordered requests, and a
  // head of epoch e waits for those of epoch !e
  assign read_timeout_fields = read_info_t'(read_timeout_info);
  assign read_timeout_ordered = read_timeout && read_timeout_was_ordered;
  assign ordered_hold[0] = ordered_open[1] || stale_q[1];
  assign ordered_hold[1] = ordered_open[0] || stale_q[0];
  assign settle_running = stale_q[!epoch_q] && old_bank_released_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stale_q        <= '0;
      settle_count_q <= '0;
    end else begin
      if (settle_running) begin
        if (settle_count_q >= settle) begin
          stale_q[!epoch_q] <= 1'b0;
          settle_count_q    <= '0;
        end else begin
          settle_count_q <= settle_count_q + 1'b1;
        end
      end else begin
        settle_count_q <= '0;
      end

      if (read_timeout_ordered) stale_q[read_timeout_epoch] <= 1'b1;
      if (write_timeout && write_timeout_was_ordered) stale_q[write_timeout_epoch] <= 1'b1;
    end
  end

  // Injection
  logic write_open;
  logic write_head_held;

  // Scheduled injection and ejection
  lny_ni_sched u_sched (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .active_i        (active_q),
      .tile_xy_i       (tile_xy_i),
      .time_i          (time_i),
      .time_valid_i    (time_valid_i),
      .time_load_i     (time_load_i),
      .sched_tx_valid_i(sched_tx_valid_i),
      .sched_tx_i      (sched_tx_i),
      .sched_tx_ready_o(sched_tx_ready_o),
      .sched_rx_valid_o(sched_rx_valid_o),
      .sched_rx_o      (sched_rx_o),
      .sched_rx_ready_i(sched_rx_ready_i),
      .inject_valid_o  (sched_valid),
      .inject_flit_o   (sched_flit),
      .inject_taken_i  (sched_pop),
      .eject_valid_i   (eject_valid_i && eject_flit_i.vc == VcSched),
      .eject_flit_i    (eject_flit_i),
      .eject_pop_o     (sched_eject_pop),
      .injected_o      (sched_injected_o),
      .late_o          (sched_late_o),
      .delivered_o     (sched_delivered_o)
  );

  lny_ni_inject #(
      .SharedBits(SharedBits)
  ) u_inject (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .epoch_i         (epoch_q),
      .ordered_hold_i  (ordered_hold),
      .quiet_hold_i    (quiet_hold),
      .inject_shared_i (inject_shared),
      .rsp_valid_i     (rsp_valid),
      .rsp_flit_i      (rsp_flit),
      .rsp_pop_o       (rsp_pop),
      .write_valid_i   (write_valid),
      .write_flit_i    (write_flit),
      .write_pop_o     (write_pop),
      .read_valid_i    (read_valid),
      .read_head_i     (read_head),
      .read_pop_o      (read_pop),
      .sched_valid_i   (sched_valid),
      .sched_flit_i    (sched_flit),
      .sched_pop_o     (sched_pop),
      .inject_valid_o  (inject_valid_o),
      .inject_flit_o   (inject_flit_o),
      .inject_credit_i (inject_credit_i),
      .reservation_i   (inject_reserve_i),
      .read_inject_o   (read_inject),
      .write_inject_o  (write_inject),
      .inject_tag_o    (inject_tag),
      .inject_ordered_o(inject_ordered),
      .inject_epoch_o  (inject_epoch),
      .write_open_o    (write_open),
      .write_held_o    (write_head_held),
      .write_sent_o    (write_sent)
  );

  // ---------------------------------------------------------------------
  // Timeout sweep and events
  // ---------------------------------------------------------------------

  logic             sweep_phase_q;
  logic             timeout_empty;
  logic             timeout_full;
  logic       [1:0] timeout_count;
  log_event_t       timeout_event;
  log_event_t       timeout_head;
  log_event_t       event_q;

  assign read_sweep  = timeout_empty && !sweep_phase_q;
  assign write_sweep = timeout_empty && sweep_phase_q;

  always_comb begin
    timeout_event          = '0;
    timeout_event.valid    = 1'b1;
    timeout_event.reason   = EVENT_TIMEOUT;
    timeout_event.port     = PORT_L;
    timeout_event.vc       = VcNone;
    timeout_event.head.src = tile_xy_i;
    if (read_timeout) begin
      timeout_event.head.epoch = read_timeout_epoch;
      timeout_event.head.kind  = read_timeout_fields.atomic ? KIND_ATOMIC_REQ : KIND_READ_REQ;
      timeout_event.head.dst   = read_timeout_fields.dst;
    end else begin
      timeout_event.head.epoch = write_timeout_epoch;
      timeout_event.head.kind  = KIND_WRITE_REQ;
      timeout_event.head.dst   = tile_xy_t'(write_timeout_info);
    end
  end

  lny_fifo #(
      .Depth (2),
      .data_t(log_event_t)
  ) u_timeout_events (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .push_i (read_timeout || write_timeout),
      .data_i (timeout_event),
      .full_o (timeout_full),
      .pop_i  (!timeout_empty),
      .data_o (timeout_head),
      .empty_o(timeout_empty),
      .count_o(timeout_count)
  );

  assign poison_ready = timeout_empty;

  // Stale packets are logged when the event port is free. One of each kind
  // waits for it, and the counters see every one.
  logic       stale_request_wait_q;
  logic       stale_response_wait_q;
  head_base_t stale_request_head_q;
  head_base_t stale_response_head_q;
  logic       report_stale_request;
  logic       report_stale_response;

  assign report_stale_request = timeout_empty && !poison_valid && stale_request_wait_q;
  assign report_stale_response = timeout_empty && !poison_valid && !stale_request_wait_q &&
      stale_response_wait_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sweep_phase_q         <= 1'b0;
      event_q               <= '0;
      stale_request_wait_q  <= 1'b0;
      stale_response_wait_q <= 1'b0;
      stale_request_head_q  <= '0;
      stale_response_head_q <= '0;
    end else begin
      sweep_phase_q <= !sweep_phase_q;
      event_q       <= '0;
      if (!timeout_empty) begin
        event_q <= timeout_head;
      end else if (poison_valid) begin
        event_q.valid  <= 1'b1;
        event_q.reason <= EVENT_POISONED_REQ;
        event_q.port   <= PORT_L;
        event_q.vc     <= poison_vc;
        event_q.head   <= poison_head;
      end else if (stale_request_wait_q) begin
        event_q.valid  <= 1'b1;
        event_q.reason <= EVENT_STALE_REQUEST;
        event_q.port   <= PORT_L;
        event_q.vc     <= VcNone;
        event_q.head   <= stale_request_head_q;
      end else if (stale_response_wait_q) begin
        event_q.valid  <= 1'b1;
        event_q.reason <= EVENT_STALE_RESPONSE;
        event_q.port   <= PORT_L;
        event_q.vc     <= VcNone;
        event_q.head   <= stale_response_head_q;
      end

      if (report_stale_request) stale_request_wait_q <= 1'b0;
      if (stale_request && (!stale_request_wait_q || report_stale_request)) begin
        stale_request_wait_q <= 1'b1;
        stale_request_head_q <= stale_request_head;
      end
      if (report_stale_response) stale_response_wait_q <= 1'b0;
      if (stale_response && (!stale_response_wait_q || report_stale_response)) begin
        stale_response_wait_q <= 1'b1;
        stale_response_head_q <= stale_response_head;
      end
    end
  end

  assign event_o = event_q;

  // Registers
  lny_ni_regs #(
      .reg_req_t  (reg_req_t),
      .reg_rsp_t  (reg_rsp_t),
      .TimeoutBits(TimeoutBits - 1),
      .SettleBits (SettleBits),
      .SharedBits (SharedBits)
  ) u_regs (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .reg_req_i(reg_req_i),
      .reg_rsp_o(reg_rsp_o),
      .timeout_o(timeout),
      .settle_o(settle),
      .inject_shared_o(inject_shared),
      .quiet_o(quiet),
      .read_tags_i(read_in_use),
      .write_tags_i(write_in_use),
      .hold_i({
        parked,
        start_wait_q,
        quiet_hold,
        write_valid && !write_open && write_head_held,
        stale_q[epoch_q],
        stale_q[!epoch_q],
        ordered_open[!epoch_q]
      }),
      .ordered_epoch0_i(ordered_count[0]),
      .ordered_epoch1_i(ordered_count[1]),
      .timeout_event_i(read_timeout || write_timeout),
      .error_in_i(error_in),
      .error_out_i(error_out),
      .stale_request_i(stale_request),
      .stale_response_i(stale_response)
  );

  // Assertions
  if (HeadBits > DataBits) begin : g_head_check
    $error("lny_ni: the head does not fit in one flit");
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni) int'(timeout_count) <= 2)
  else $error("lny_ni: timeout event queue past its depth");

  assert property (@(posedge clk_i) disable iff (!rst_ni) write_stream_valid |-> !$isunknown(
      {write_stream_tag, write_stream_info}
  ))
  else $error("lny_ni: unknown state on a returned write tag");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      eject_valid_i |-> !eject_full[eject_flit_i.vc])
  else $error("lny_ni: flit ejected into a full VC buffer");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      eject_valid_i |-> eject_flit_i.vc < vc_t'(VcCount))
  else $error("lny_ni: ejected flit on an unknown VC");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (read_timeout || write_timeout) |-> !timeout_full)
  else $error("lny_ni: timeout event lost");

  assert property (@(posedge clk_i) disable iff (!rst_ni) !(read_timeout && write_timeout))
  else $error("lny_ni: two timeouts in one cycle");

  // Flits held and not yet credited plus credits owed never exceed what
  // the router counts
  for (genvar vc = 0; vc < VcCount; vc++) begin : g_pending_check
    localparam int Early = (vc == int'(VcReqEscape)) ? 1 : 0;

    assert property (@(posedge clk_i) disable iff (!rst_ni)
        int'(eject_count[vc]) - Early * int'(early_q) + int'(pending_q[vc]) <=
        ((vc == int'(VcSched)) ? 2 * NiEjectDepth : NiEjectDepth))
    else $error("lny_ni: more credits owed than buffer slots");
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      int'(early_q) <= NiEscapeSpare && int'(early_q) <= int'(eject_count[VcReqEscape]))
  else $error("lny_ni: more early credits than escape flits held");

  assert property (@(posedge clk_i) disable iff (!rst_ni) !active_q |->
      !core_rsp_o.ar_ready && !core_rsp_o.aw_ready && !core_rsp_o.w_ready &&
      !guard_error_ready_o)
  else $error("lny_ni: ready in the first cycle after reset");

endmodule
