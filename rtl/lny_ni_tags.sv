// Tag table for one tag space of the network interface
//
// Tags come from a free list and are linked per AXI ID at allocation, so
// a tag may hand its response to the core only when it is done and heads
// its ID's list. The deadline starts at allocation, and a sweep reads one
// start time per enabled cycle and times out tags bound for the network
// that have not completed. A tag returns to the free list once its
// response has been taken, its request has left and nothing holds it.

module lny_ni_tags
  import lny_pkg::*;
#(
    parameter  int Tags          = 64,
    parameter  int InfoBits      = 8,
    parameter  int CompletePorts = 3,
    parameter  int TimeoutBits   = 25,
    localparam int CountBits     = $clog2(Tags + 1),
    localparam int IdCount       = 2 ** IdBits
) (
    input  logic                                        clk_i,
    input  logic                                        rst_ni,
    // Allocation
    input  logic                                        alloc_i,
    input  logic      [       IdBits-1:0]               alloc_id_i,
    input  logic      [     InfoBits-1:0]               alloc_info_i,
    input  logic                                        alloc_network_i,
    input  logic      [  TimeoutBits-1:0]               alloc_start_i,
    input  issue_t                                      alloc_stamp_i,
    output logic                                        alloc_ready_o,
    output logic      [      TagBits-1:0]               alloc_tag_o,
    output logic      [      GenBits-1:0]               alloc_gen_o,
    // Head injected
    input  logic                                        inject_i,
    input  logic      [      TagBits-1:0]               inject_tag_i,
    input  logic                                        inject_epoch_i,
    input  logic                                        inject_ordered_i,
    // Completion
    input  logic      [CompletePorts-1:0]               complete_i,
    input  logic      [CompletePorts-1:0][ TagBits-1:0] complete_tag_i,
    input  axi_resp_e [CompletePorts-1:0]               complete_resp_i,
    // State seen by the receiver
    output logic      [         Tags-1:0]               waiting_o,
    output logic      [         Tags-1:0]               done_o,
    output logic      [         Tags-1:0][  IdBits-1:0] id_o,
    output logic      [         Tags-1:0][InfoBits-1:0] info_o,
    output logic      [      IdCount-1:0]               id_live_o,
    output logic      [         Tags-1:0][ GenBits-1:0] gen_o,
    output issue_t    [         Tags-1:0]               stamp_o,
    input  logic      [         Tags-1:0]               hold_i,
    // Response stream
    output logic                                        stream_valid_o,
    output logic      [      TagBits-1:0]               stream_tag_o,
    output logic      [       IdBits-1:0]               stream_id_o,
    output axi_resp_e                                   stream_resp_o,
    output logic      [     InfoBits-1:0]               stream_info_o,
    input  logic                                        take_i,
    // Timeout sweep
    input  logic                                        sweep_i,
    input  logic      [  TimeoutBits-1:0]               now_i,
    input  logic      [  TimeoutBits-2:0]               timeout_i,
    output logic                                        timeout_o,
    output logic                                        timeout_epoch_o,
    output logic                                        timeout_ordered_o,
    output logic      [     InfoBits-1:0]               timeout_info_o,
    output logic      [    CountBits-1:0]               in_use_o
);

  typedef logic [TagBits-1:0] tag_t;
  typedef logic [GenBits-1:0] gen_t;

  localparam logic [CountBits-1:0] AllTags = CountBits'(Tags);

  // Per-tag state
  logic [Tags-1:0] busy_q;
  logic [Tags-1:0] live_q;
  logic [Tags-1:0] waiting_q;
  logic [Tags-1:0] unsent_q;
  logic [Tags-1:0] done_q;
  logic [Tags-1:0] head_q;
  logic [Tags-1:0] has_next_q;
  logic [Tags-1:0] epoch_q;
  logic [Tags-1:0] ordered_q;
  tag_t [Tags-1:0] next_q;
  gen_t [Tags-1:0] gen_q;
  issue_t [Tags-1:0] stamp_q;
  logic [Tags-1:0][IdBits-1:0] id_q;
  logic [Tags-1:0][InfoBits-1:0] info_q;
  axi_resp_e [Tags-1:0] resp_q;
  tag_t tail_q[IdCount];

  logic [CountBits-1:0] fresh_q;
  logic [CountBits-1:0] in_use_q;

  localparam int PickGroup = 8;
  localparam int PickGroups = Tags / PickGroup;

  // Lowest set bit in two levels of eight, which is much shallower than
  // one carry chain across all the tags
  function automatic logic [Tags-1:0] lowest_set(logic [Tags-1:0] bits);
    logic [PickGroups-1:0] group_any;
    logic [PickGroups-1:0] group_first;
    logic [PickGroup-1:0] member;
    logic [Tags-1:0] pick;
    for (int group = 0; group < PickGroups; group++) begin
      group_any[group] = |bits[group*PickGroup+:PickGroup];
    end
    group_first = group_any & (~group_any + 1'b1);
    for (int group = 0; group < PickGroups; group++) begin
      member = bits[group*PickGroup+:PickGroup];
      pick[group*PickGroup+:PickGroup] = group_first[group] ? (member & (~member + 1'b1)) : '0;
    end
    return pick;
  endfunction

  // Positions above a one-hot bit
  function automatic logic [Tags-1:0] above(logic [Tags-1:0] onehot);
    logic [PickGroups-1:0] group_hit;
    logic [PickGroups-1:0] groups_before;
    logic [PickGroup-1:0] members_before;
    logic [Tags-1:0] result;
    for (int group = 0; group < PickGroups; group++) begin
      group_hit[group] = |onehot[group*PickGroup+:PickGroup];
    end
    for (int group = 0; group < PickGroups; group++) begin
      groups_before = '0;
      for (int other = 0; other < group; other++) groups_before[other] = 1'b1;
      for (int member = 0; member < PickGroup; member++) begin
        members_before = '0;
        for (int other = 0; other <= member; other++) members_before[other] = 1'b1;
        result[group*PickGroup+member] = |(group_hit & groups_before) |
            |(onehot[group*PickGroup+:PickGroup] & members_before);
      end
    end
    return ~result;
  endfunction

  function automatic tag_t encode(logic [Tags-1:0] onehot);
    tag_t index;
    index = '0;
    for (int bit_index = 0; bit_index < Tags; bit_index++) begin
      if (onehot[bit_index]) index |= tag_t'(bit_index);
    end
    return index;
  endfunction

  // Free list
  logic free_empty;
  logic free_full;
  logic free_push;
  logic free_pop;
  tag_t free_tag;
  tag_t free_head;
  logic [Tags-1:0] freeable;
  logic [Tags-1:0] free_pick;
  logic [$clog2(Tags+1)-1:0] free_count;

  assign freeable  = busy_q & ~live_q & ~hold_i & ~unsent_q;
  assign free_pick = lowest_set(freeable);
  assign free_push = |freeable;
  assign free_tag  = encode(free_pick);

  lny_fifo #(
      .Depth (Tags),
      .data_t(tag_t)
  ) u_free_list (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .push_i (free_push),
      .data_i (free_tag),
      .full_o (free_full),
      .pop_i  (free_pop),
      .data_o (free_head),
      .empty_o(free_empty),
      .count_o(free_count)
  );

  logic [   Tags-1:0] stream_grant;
  tag_t               stream_next;
  logic               stream_has_next;
  logic [        1:0] stream_resp;

  // Allocation
  logic               fresh_left;
  tag_t               alloc_tag;
  tag_t               tail_tag;
  logic               tail_linked;
  logic               orphan;
  logic               orphan_q;
  tag_t               orphan_tag_q;
  logic [IdCount-1:0] chain_open_q;

  assign fresh_left = fresh_q != AllTags;
  assign alloc_ready_o = fresh_left || !free_empty;
  assign alloc_tag = fresh_left ? tag_t'(fresh_q) : free_head;
  assign free_pop = alloc_i && !fresh_left;
  assign alloc_tag_o = alloc_tag;
  assign alloc_gen_o = gen_q[alloc_tag];

  // The ID's last tag takes the new one as its successor while its chain
  // is open. The decision reads only the per-ID flag, so it never waits on
  // the stream pick. If that last tag is taken in the same cycle, the new
  // tag is linked behind a tag that is leaving, and it becomes head one
  // cycle later instead. It cannot be done by then.
  assign tail_tag = tail_q[alloc_id_i];
  assign tail_linked = chain_open_q[alloc_id_i];
  assign orphan = alloc_i && tail_linked && take_i && !stream_has_next && stream_id_o == alloc_id_i;

  // Response stream, round robin in two levels of eight like the free
  // pick, because a carry chain over 64 tags does not fit the cycle
  logic [Tags-1:0] stream_ready;
  logic [Tags-1:0] stream_masked;
  logic            stream_granted;
  logic [Tags-1:0] stream_after_q;

  assign stream_ready   = done_q & head_q & live_q;
  assign stream_masked  = stream_ready & stream_after_q;
  assign stream_grant   = lowest_set((|stream_masked) ? stream_masked : stream_ready);
  assign stream_granted = |stream_ready;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) stream_after_q <= '1;
    else if (take_i) stream_after_q <= above(stream_grant);
  end

  // Fields of the picked tag are selected by the one-hot grant, which is
  // shallower than encoding it and indexing
  always_comb begin
    stream_id_o     = '0;
    stream_resp     = '0;
    stream_info_o   = '0;
    stream_next     = '0;
    stream_has_next = 1'b0;
    for (int tag = 0; tag < Tags; tag++) begin
      if (stream_grant[tag]) begin
        stream_id_o |= id_q[tag];
        stream_resp |= 2'(resp_q[tag]);
        stream_info_o |= info_q[tag];
        stream_next |= next_q[tag];
        stream_has_next |= has_next_q[tag];
      end
    end
  end

  assign stream_resp_o  = axi_resp_e'(stream_resp);

  assign stream_valid_o = stream_granted;
  assign stream_tag_o   = encode(stream_grant);

  // Sweep in three steps: read a start time, compare it, then time the
  // tag out. The compare gets a cycle of its own because the subtract and
  // the compare are two carry chains.
  tag_t sweep_tag_q;
  logic check_q;
  tag_t check_tag_q;
  logic alloc_last_q;
  tag_t alloc_last_tag_q;
  logic decide_q;
  tag_t decide_tag_q;
  logic over_q;
  logic skip_q;
  logic [TimeoutBits-1:0] start_time;
  logic [TimeoutBits-1:0] elapsed;
  logic check_completed;
  logic expired;
  logic stale_read;
  logic [Tags-1:0] sweepable;

  lny_ram #(
      .Depth(Tags),
      .Width(TimeoutBits)
  ) u_start_time (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .write_enable_i (alloc_i),
      .write_address_i(alloc_tag),
      .write_data_i   (alloc_start_i),
      .read_enable_i  (sweep_i),
      .read_address_i (sweep_tag_q),
      .read_data_o    (start_time)
  );

  assign elapsed = now_i - start_time;
  assign stale_read = alloc_last_q && alloc_last_tag_q == check_tag_q;
  assign sweepable = (waiting_q | unsent_q) & ~done_q;

  always_comb begin
    check_completed = 1'b0;
    for (int port = 0; port < CompletePorts; port++) begin
      if (complete_i[port] && complete_tag_i[port] == decide_tag_q) check_completed = 1'b1;
    end
  end

  // A start time read in the cycle its tag was given out, or compared in
  // the cycle after, belongs to an older request, so we skip that tag
  // until the next pass. The compare only counts for a tag bound for the
  // network whose read was not stale, because the start time of any other
  // tag may be unwritten memory.
  assign expired = decide_q && over_q && sweepable[decide_tag_q] && !check_completed && !skip_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sweep_tag_q      <= '0;
      check_q          <= 1'b0;
      check_tag_q      <= '0;
      alloc_last_q     <= 1'b0;
      alloc_last_tag_q <= '0;
      decide_q         <= 1'b0;
      decide_tag_q     <= '0;
      over_q           <= 1'b0;
      skip_q           <= 1'b0;
    end else begin
      check_q      <= sweep_i;
      alloc_last_q <= alloc_i;
      if (alloc_i) alloc_last_tag_q <= alloc_tag;
      if (sweep_i) begin
        sweep_tag_q <= sweep_tag_q + 1'b1;
        check_tag_q <= sweep_tag_q;
      end
      decide_q <= check_q;
      decide_tag_q <= check_tag_q;
      over_q <= sweepable[check_tag_q] && !stale_read && (timeout_i != '0) &&
          (elapsed >= TimeoutBits'(timeout_i));
      skip_q <= stale_read || (alloc_i && alloc_tag == check_tag_q);
    end
  end

  assign timeout_o         = expired;
  assign timeout_epoch_o   = epoch_q[decide_tag_q];
  assign timeout_ordered_o = waiting_q[decide_tag_q] && ordered_q[decide_tag_q];
  assign timeout_info_o    = info_q[decide_tag_q];

  // Tag state
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q     <= '0;
      live_q     <= '0;
      waiting_q  <= '0;
      unsent_q   <= '0;
      done_q     <= '0;
      head_q     <= '0;
      has_next_q <= '0;
      epoch_q    <= '0;
      ordered_q  <= '0;
      next_q     <= '0;
      gen_q      <= '0;
      stamp_q    <= '0;
      id_q       <= '0;
      info_q     <= '0;
      for (int tag = 0; tag < Tags; tag++) resp_q[tag] <= RESP_OKAY;
      fresh_q  <= '0;
      in_use_q <= '0;
    end else begin
      busy_q <= busy_q & ~free_pick;

      if (take_i) begin
        live_q[stream_tag_o] <= 1'b0;
        if (stream_has_next) head_q[stream_next] <= 1'b1;
      end

      if (orphan_q) head_q[orphan_tag_q] <= 1'b1;

      if (alloc_i) begin
        if (fresh_left) fresh_q <= fresh_q + 1'b1;
        busy_q[alloc_tag]     <= 1'b1;
        live_q[alloc_tag]     <= 1'b1;
        waiting_q[alloc_tag]  <= 1'b0;
        unsent_q[alloc_tag]   <= alloc_network_i;
        done_q[alloc_tag]     <= 1'b0;
        head_q[alloc_tag]     <= !tail_linked;
        has_next_q[alloc_tag] <= 1'b0;
        ordered_q[alloc_tag]  <= 1'b0;
        stamp_q[alloc_tag]    <= alloc_stamp_i;
        id_q[alloc_tag]       <= alloc_id_i;
        info_q[alloc_tag]     <= alloc_info_i;
        if (tail_linked) begin
          has_next_q[tail_tag] <= 1'b1;
          next_q[tail_tag]     <= alloc_tag;
        end
      end

      // A request that timed out before it left does not wait for an answer
      if (inject_i) begin
        waiting_q[inject_tag_i] <= !done_q[inject_tag_i];
        unsent_q[inject_tag_i]  <= 1'b0;
        epoch_q[inject_tag_i]   <= inject_epoch_i;
        ordered_q[inject_tag_i] <= inject_ordered_i;
      end

      for (int port = 0; port < CompletePorts; port++) begin
        if (complete_i[port]) begin
          done_q[complete_tag_i[port]]    <= 1'b1;
          waiting_q[complete_tag_i[port]] <= 1'b0;
          resp_q[complete_tag_i[port]]    <= complete_resp_i[port];
        end
      end

      if (expired) begin
        done_q[decide_tag_q]    <= 1'b1;
        waiting_q[decide_tag_q] <= 1'b0;
        resp_q[decide_tag_q]    <= RESP_SLVERR;
        gen_q[decide_tag_q]     <= gen_q[decide_tag_q] + 1'b1;
      end

      in_use_q <= in_use_q + CountBits'(alloc_i) - CountBits'(free_push);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int id = 0; id < IdCount; id++) tail_q[id] <= '0;
    end else if (alloc_i) begin
      tail_q[alloc_id_i] <= alloc_tag;
    end
  end

  // Open chains: the ID's last tag is live and has no successor
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      chain_open_q <= '0;
      orphan_q     <= 1'b0;
      orphan_tag_q <= '0;
    end else begin
      if (take_i && !stream_has_next) chain_open_q[stream_id_o] <= 1'b0;
      if (alloc_i) chain_open_q[alloc_id_i] <= 1'b1;
      orphan_q     <= orphan;
      orphan_tag_q <= alloc_tag;
    end
  end

  assign waiting_o = waiting_q;
  assign done_o    = done_q;
  assign id_o      = id_q;
  assign info_o    = info_q;
  assign id_live_o = chain_open_q;
  assign gen_o     = gen_q;
  assign stamp_o   = stamp_q;
  assign in_use_o  = in_use_q;

  // Assertions
  if (Tags % PickGroup != 0) begin : g_tags_check
    $error("lny_ni_tags: Tags must be a multiple of eight");
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni) alloc_i |-> alloc_ready_o)
  else $error("lny_ni_tags: allocation without a free tag");

  assert property (@(posedge clk_i) disable iff (!rst_ni) alloc_i |-> !busy_q[alloc_tag])
  else $error("lny_ni_tags: allocated tag is busy");

  assert property (@(posedge clk_i) disable iff (!rst_ni) free_push |-> !free_full)
  else $error("lny_ni_tags: free list overflow");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      int'(free_count) + int'(in_use_q) + int'(AllTags) - int'(fresh_q) == Tags)
  else $error("lny_ni_tags: tag lost or duplicated");

  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(
      stream_grant
  ) && (stream_grant & ~stream_ready) == '0)
  else $error("lny_ni_tags: stream grant not one of the ready tags");

  assert property (@(posedge clk_i) disable iff (!rst_ni) take_i |-> stream_valid_o)
  else $error("lny_ni_tags: take without a ready tag");

  assert property (@(posedge clk_i) disable iff (!rst_ni) inject_i |-> unsent_q[inject_tag_i] &&
      !waiting_q[inject_tag_i])
  else $error("lny_ni_tags: injection for a tag not awaiting it");

  assert property (@(posedge clk_i) disable iff (!rst_ni) (waiting_q & unsent_q) == '0)
  else $error("lny_ni_tags: tag both unsent and waiting");

  assert property (@(posedge clk_i) disable iff (!rst_ni) (live_q & ~busy_q) == '0)
  else $error("lny_ni_tags: live tag not busy");

  for (genvar id = 0; id < IdCount; id++) begin : g_chain_check
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        chain_open_q[id] == (live_q[tail_q[id]] && id_q[tail_q[id]] == IdBits'(unsigned'(id)) &&
        !has_next_q[tail_q[id]]))
    else $error("lny_ni_tags: open-chain flag of ID %0d disagrees with its last tag", id);
  end

endmodule
