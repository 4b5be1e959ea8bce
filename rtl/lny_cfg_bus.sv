// Register-bus arbiter, decoder and fan-out with a target time-out
//
// The bus carries one access at a time for two masters, APB and the TAP.
// When the bus is idle we take the APB request if there is one, else the
// TAP's, decode its word address into a target, drive that target's valid
// from a register until it answers, and pass the answer back to the owner
// as a one-cycle ready. A target that has not answered after TimeoutCycles
// cycles of valid loses the access: valid falls and the owner gets an error.

module lny_cfg_bus #(
    parameter  type reg_req_t     = lny_pkg::reg_req_t,
    parameter  type reg_rsp_t     = lny_pkg::reg_rsp_t,
    parameter  int  TimeoutCycles = 64,
    localparam int  Targets       = lny_pkg::RegTargets
) (
    input  logic                   clk_i,
    input  logic                   rst_ni,
    input  reg_req_t               apb_req_i,
    output reg_rsp_t               apb_rsp_o,
    input  reg_req_t               tap_req_i,
    output reg_rsp_t               tap_rsp_o,
    output reg_req_t [Targets-1:0] target_req_o,
    input  reg_rsp_t [Targets-1:0] target_rsp_i,
    output reg_req_t               global_req_o,
    input  reg_rsp_t               global_rsp_i,
    output reg_req_t               count_req_o,
    input  reg_rsp_t               count_rsp_i,
    output logic                   timeout_o
);

  import lny_pkg::*;

  // Internal sinks follow the external targets
  localparam int Sinks = Targets + 2;
  localparam int SinkGlobal = Targets;
  localparam int SinkCount = Targets + 1;
  localparam int SinkBits = $clog2(Sinks);
  localparam int TimerBits = $clog2(TimeoutCycles);
  localparam logic [Sinks-1:0] FirstSink = Sinks'(1);
  localparam logic [TimerBits-1:0] TimerLast = TimerBits'(TimeoutCycles - 1);

  typedef enum logic [1:0] {
    StateIdle,
    StateAccess,
    StateAnswer
  } state_e;

  typedef struct packed {
    logic                mapped;
    logic [SinkBits-1:0] sink;
  } decode_t;

  // Block decode on the word address
  function automatic decode_t decode(reg_addr_t addr);
    decode_t result;
    result.mapped = 1'b1;
    result.sink   = SinkBits'(SinkGlobal);
    if (addr >= RegSlotBase) begin
      result.sink = SinkBits'(RegTargetSlot);
    end else if (addr >= RegTableBase) begin
      result.sink = SinkBits'(RegTargetSwitch);
    end else if (addr >= RegCountBase) begin
      result.sink = SinkBits'(SinkCount);
    end else if (addr >= RegSlotCtrlBase) begin
      result.sink = SinkBits'(RegTargetSlot);
    end else if (addr >= RegTimeBase) begin
      result.sink = SinkBits'(RegTargetTime);
    end else if (addr >= RegNiBase) begin
      result.sink = SinkBits'(RegTargetNi);
    end else if (addr >= RegRouterBase) begin
      result.sink = SinkBits'(RegTargetSwitch);
    end else if (addr >= RegLinkBase) begin
      result.sink = SinkBits'(addr[7:6]);
    end
    return result;
  endfunction

  state_e                    state_q;
  logic                      owner_tap_q;
  logic                      take_tap;
  logic                      pick_valid;
  reg_addr_t                 pick_addr;
  reg_req_t                  bus_req;
  decode_t                   target;
  logic      [    Sinks-1:0] sink_valid_q;
  reg_rsp_t  [    Sinks-1:0] sink_rsp;
  logic      [    Sinks-1:0] sink_ready;
  logic                      answered;
  logic                      expired;
  logic      [TimerBits-1:0] timer_q;
  reg_rsp_t                  answer;
  reg_rsp_t                  bus_rsp_q;
  logic                      timeout_q;

  // Arbiter. APB wins a tie, and the owner holds the bus until its answer
  // has been passed back.
  assign take_tap   = !apb_req_i.valid;
  assign pick_valid = apb_req_i.valid || tap_req_i.valid;
  assign pick_addr  = take_tap ? tap_req_i.addr : apb_req_i.addr;
  assign target     = decode(pick_addr);

  // Targets see the owner's fields, selected by a flop
  assign bus_req    = owner_tap_q ? tap_req_i : apb_req_i;

  // Answers from the sinks
  always_comb begin
    for (int sink = 0; sink < Targets; sink++) begin
      sink_rsp[sink] = target_rsp_i[sink];
    end
    sink_rsp[SinkGlobal] = global_rsp_i;
    sink_rsp[SinkCount]  = count_rsp_i;
    for (int sink = 0; sink < Sinks; sink++) begin
      sink_ready[sink] = sink_valid_q[sink] && sink_rsp[sink].ready;
    end
  end

  assign answered = |sink_ready;
  assign expired  = (timer_q == TimerLast) && !answered;

  // The valid sink is one-hot, so an AND-OR picks its answer
  always_comb begin
    answer = '0;
    for (int sink = 0; sink < Sinks; sink++) begin
      if (sink_ready[sink]) answer = answer | sink_rsp[sink];
    end
  end

  // Access control
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q      <= StateIdle;
      owner_tap_q  <= 1'b0;
      sink_valid_q <= '0;
      timer_q      <= '0;
      bus_rsp_q    <= '0;
      timeout_q    <= 1'b0;
    end else begin
      bus_rsp_q <= '0;
      timeout_q <= 1'b0;
      case (state_q)
        StateIdle: begin
          if (pick_valid) owner_tap_q <= take_tap;
          if (pick_valid && !target.mapped) begin
            bus_rsp_q.ready <= 1'b1;
            bus_rsp_q.error <= 1'b1;
            state_q         <= StateAnswer;
          end else if (pick_valid) begin
            sink_valid_q <= FirstSink << target.sink;
            timer_q      <= '0;
            state_q      <= StateAccess;
          end
        end
        StateAccess: begin
          if (answered) begin
            sink_valid_q    <= '0;
            bus_rsp_q.ready <= 1'b1;
            bus_rsp_q.error <= answer.error;
            bus_rsp_q.rdata <= bus_req.write ? '0 : answer.rdata;
            state_q         <= StateAnswer;
          end else if (expired) begin
            sink_valid_q    <= '0;
            bus_rsp_q.ready <= 1'b1;
            bus_rsp_q.error <= 1'b1;
            timeout_q       <= 1'b1;
            state_q         <= StateAnswer;
          end else begin
            timer_q <= timer_q + 1'b1;
          end
        end
        default: begin
          state_q <= StateIdle;
        end
      endcase
    end
  end

  // Fan-out: fields are shared, only valid is per target
  always_comb begin
    for (int sink = 0; sink < Targets; sink++) begin
      target_req_o[sink]       = bus_req;
      target_req_o[sink].valid = sink_valid_q[sink];
    end
    global_req_o       = bus_req;
    global_req_o.valid = sink_valid_q[SinkGlobal];
    count_req_o        = bus_req;
    count_req_o.valid  = sink_valid_q[SinkCount];
  end

  // Answers go to the owner only
  always_comb begin
    apb_rsp_o       = bus_rsp_q;
    tap_rsp_o       = bus_rsp_q;
    apb_rsp_o.ready = bus_rsp_q.ready && !owner_tap_q;
    tap_rsp_o.ready = bus_rsp_q.ready && owner_tap_q;
  end
  assign timeout_o = timeout_q;

  // Assertions
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(sink_valid_q))
  else $error("lny_cfg_bus: more than one target selected");

  assert property (@(posedge clk_i) disable iff (!rst_ni) !(|sink_valid_q && !bus_req.valid))
  else $error("lny_cfg_bus: request dropped during an access");

  assert property (@(posedge clk_i) disable iff (!rst_ni) state_q == StateAccess && $past(
      state_q
  ) == StateAccess |-> $stable(
      bus_req
  ))
  else $error("lny_cfg_bus: request changed during an access");

  assert property (@(posedge clk_i) disable iff (!rst_ni) !(bus_rsp_q.ready && !bus_req.valid))
  else $error("lny_cfg_bus: answer without a request");

  assert property (@(posedge clk_i) disable iff (!rst_ni) state_q != StateIdle |=> $stable(
      owner_tap_q
  ))
  else $error("lny_cfg_bus: owner changed during an access");

endmodule
