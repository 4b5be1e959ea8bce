// Event and flit counters of one router, read on the register bus
//
// Flits leaving each output port are counted by class, and unit events are
// counted by reason (per mesh port for the link events). The increments of
// a cycle are registered first and added in the next cycle, so a counter
// lags its inputs by one cycle. Flit counters wrap, event counters stick
// at all ones. A write to a counter, or to COUNT_CLEAR, zeroes it.

module lny_cfg_count #(
    parameter type reg_req_t  = lny_pkg::reg_req_t,
    parameter type reg_rsp_t  = lny_pkg::reg_rsp_t,
    parameter int  EventCount = 1,
    parameter int  CountBits  = lny_pkg::RegDataBits
) (
    input  logic                                         clk_i,
    input  logic                                         rst_ni,
    input  reg_req_t                                     reg_req_i,
    output reg_rsp_t                                     reg_rsp_o,
    input  lny_pkg::log_event_t [        EventCount-1:0] event_i,
    input  logic                [lny_pkg::PortCount-1:0] flit_valid_i,
    input  lny_pkg::vc_t        [lny_pkg::PortCount-1:0] flit_vc_i
);

  import lny_pkg::*;

  localparam int Classes = 3;
  localparam int ClassSched = 2;
  localparam int FlitCounters = PortCount * Classes;
  localparam int LinkReasons = 3;
  localparam int FirstLink = FlitCounters;
  localparam int FirstRouter = FirstLink + LinkReasons * MeshPorts;
  localparam int Counters = FirstRouter + 3;
  localparam int FirstEvent = FirstLink;
  localparam int EventCounters = Counters - FirstEvent;
  localparam int IndexBits = $clog2(Counters);
  localparam int StepBits = $clog2(EventCount + 1);

  // Word offsets in the block
  // Link counters from 0x020 (CRC, rewind, retrain, four ports each), then
  // drops, timeouts and demotions
  localparam logic [10:0] AddrCrc = 11'h020;
  localparam logic [10:0] AddrDrops = 11'h02C;
  localparam logic [10:0] AddrDemotions = 11'h02E;
  localparam logic [10:0] AddrClear = 11'h030;

  typedef struct packed {
    logic                 mapped;
    logic                 clear_all;
    logic [IndexBits-1:0] index;
  } decode_t;

  typedef logic [StepBits-1:0] step_t;

  function automatic decode_t decode(logic [10:0] offset);
    decode_t result;
    result = '{mapped: 1'b1, clear_all: 1'b0, index: '0};
    if (offset < 11'h020) begin
      result.mapped = (offset[1:0] != 2'd3) && (int'(offset[10:2]) < PortCount);
      result.index  = IndexBits'(unsigned'(int'(offset[10:2]) * Classes + int'(offset[1:0])));
    end else if (offset < AddrDrops) begin
      result.index = IndexBits'(unsigned'(FirstLink + int'(offset) - int'(AddrCrc)));
    end else if (offset <= AddrDemotions) begin
      result.index = IndexBits'(unsigned'(FirstRouter + int'(offset) - int'(AddrDrops)));
    end else if (offset == AddrClear) begin
      result.clear_all = 1'b1;
    end else begin
      result.mapped = 1'b0;
    end
    return result;
  endfunction

  function automatic logic [1:0] flit_class(vc_t vc);
    if (vc_is_sched(vc)) return 2'(ClassSched);
    return 2'(vc_class(vc));
  endfunction

  function automatic logic is_drop(event_reason_e reason);
    return reason inside {EVENT_TURN_DENIED, EVENT_DEAD_OUTPUT, EVENT_EMPTY_SET,
                          EVENT_RELEASED_BANK};
  endfunction

  logic                       access;
  decode_t                    target;
  logic                       clear_one;
  logic                       clear_all;
  logic      [EventCount-1:0] hit        [EventCounters];
  step_t     [  Counters-1:0] step;
  step_t     [  Counters-1:0] step_q;
  logic      [ CountBits-1:0] count_q    [     Counters];
  reg_data_t                  count_read;

  assign target    = decode(reg_req_i.addr[10:0]);
  assign clear_one = access && reg_req_i.write && target.mapped && !target.clear_all;
  assign clear_all = access && reg_req_i.write && target.clear_all && reg_req_i.wdata[0];

  // Increments of this cycle. Each event counter adds the population count
  // of its own hit vector, which keeps the adder tree off a per-event chain.
  always_comb begin
    for (int index = 0; index < EventCount; index++) begin
      logic mesh_event;
      mesh_event = event_i[index].valid && event_i[index].port != PORT_L;
      for (int port = 0; port < MeshPorts; port++) begin
        logic this_port;
        this_port = mesh_event && event_i[index].port == port_e'(port);
        hit[port][index] = this_port && event_i[index].reason == EVENT_CRC_ERROR;
        hit[MeshPorts+port][index] = this_port && event_i[index].reason == EVENT_REWIND;
        hit[2*MeshPorts+port][index] = this_port && event_i[index].reason == EVENT_RETRAIN;
      end
      hit[FirstRouter-FirstEvent][index] = event_i[index].valid && is_drop(event_i[index].reason);
      hit[FirstRouter-FirstEvent+1][index] =
          event_i[index].valid && event_i[index].reason == EVENT_TIMEOUT;
      hit[FirstRouter-FirstEvent+2][index] =
          event_i[index].valid && event_i[index].reason == EVENT_DEMOTION;
    end
  end

  always_comb begin
    step = '0;
    for (int port = 0; port < PortCount; port++) begin
      if (flit_valid_i[port]) begin
        step[port*Classes+int'(flit_class(flit_vc_i[port]))] = step_t'(1);
      end
    end
    for (int counter = FirstEvent; counter < Counters; counter++) begin
      step[counter] = step_t'(unsigned'($countones(hit[counter-FirstEvent])));
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      step_q <= '0;
    end else begin
      step_q <= step;
    end
  end

  // Counters. A clear loads the registered increment, so the address
  // decode stays off the adder.
  for (genvar index = 0; index < Counters; index++) begin : g_counter
    logic [CountBits:0] sum;
    logic               clear;

    assign sum   = {1'b0, count_q[index]} + (CountBits + 1)'(step_q[index]);
    assign clear = clear_all || (clear_one && int'(target.index) == index);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        count_q[index] <= '0;
      end else if (clear) begin
        count_q[index] <= CountBits'(step_q[index]);
      end else if (index < FlitCounters || !sum[CountBits]) begin
        count_q[index] <= sum[CountBits-1:0];
      end else begin
        count_q[index] <= '1;
      end
    end
  end

  // Answer
  // The index field can name more counters than there are, so the read is
  // a compare per counter rather than an index into count_q.
  always_comb begin
    count_read = '0;
    for (int counter = 0; counter < Counters; counter++) begin
      if (!target.clear_all && int'(target.index) == counter) begin
        count_read[CountBits-1:0] = count_q[counter];
      end
    end
  end

  lny_cfg_answer #(
      .reg_rsp_t(reg_rsp_t)
  ) u_answer (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .valid_i  (reg_req_i.valid),
      .write_i  (reg_req_i.write),
      .error_i  (!target.mapped),
      .rdata_i  (count_read),
      .access_o (access),
      .reg_rsp_o(reg_rsp_o)
  );

  // Assertions
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(clear_one && clear_all))
  else $error("lny_cfg_count: one write decoded as two clears");

endmodule
