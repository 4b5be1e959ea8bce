// APB4 driver of one tile and the bring-up that software runs on it

module tb_mesh_apb
  import lny_pkg::*;
  import tb_mesh_pkg::*;
  import tb_mesh_agent_pkg::*;
(
    input  int       tile_i,
    input  logic     clk_i,
    input  logic     rst_ni,
    output apb_req_t req_o,
    input  apb_rsp_t rsp_i
);

  localparam int ApbLimit = 64;
  localparam int TrainLimit = 40000;

  initial req_o = '0;

  task automatic access(input bit write, input reg_addr_t addr, input reg_data_t wdata,
                        output reg_data_t rdata, output bit error);
    int waited = 0;
    req_o.psel <= 1'b1;
    req_o.penable <= 1'b0;
    req_o.pwrite <= write;
    req_o.paddr <= {addr, 2'b00};
    req_o.pwdata <= wdata;
    req_o.pstrb <= 4'hF;
    req_o.pprot <= 3'd0;
    @(posedge clk_i);
    req_o.penable <= 1'b1;
    do begin
      @(posedge clk_i);
      waited++;
    end while (!rsp_i.pready && waited < ApbLimit && rst_ni);
    rdata = rsp_i.prdata;
    error = rsp_i.pslverr || !rsp_i.pready;
    if (!rsp_i.pready && rst_ni)
      fail($sformatf("tile %0d APB: no PREADY within %0d cycles at %h", tile_i, ApbLimit, addr));
    req_o.psel <= 1'b0;
    req_o.penable <= 1'b0;
  endtask

  // Run the sequence the agent has built. An access starts on the next
  // edge, a link poll 17 edges after the last one, and the read after a tile
  // reset or the next access of a test at once.
  task automatic run_steps(apb_agent agent);
    while (agent.steps.size() > 0) begin
      apb_step   step = agent.steps.pop_front();
      reg_data_t rdata;
      bit        error;
      int        polls = 0;
      int        edges;
      if (step.kind == ApbIdle) begin
        repeat (step.cycles) @(posedge clk_i);
        continue;
      end
      edges = ((step.kind == ApbPoll) ? 17 : step.at_once ? 0 : 1) - agent.edges_taken;
      agent.edges_taken = 0;
      do begin
        repeat (edges) @(posedge clk_i);
        access(step.write, step.addr, step.data, rdata, error);
        agent.finish(step, rdata, error);
        polls += 17;
        edges = 17;
      end while (step.kind == ApbPoll && !agent.link_up(rdata) && polls < TrainLimit);
      if (step.kind == ApbPoll) agent.link_result(step, rdata);
    end
  endtask

  // One process drives the bus, so that the access code is built once per
  // tile. At each edge it starts, in this order, the read in the first cycle
  // after a tile reset with the bring-up that follows, a new bring-up round,
  // or, once traffic has started, an access that a test asks for. It looks
  // for those every eighth edge, and at every edge while they keep coming.
  initial begin
    int round;
    int ops_wait;
    bit serving;
    bit in_batch;
    round = 0;
    ops_wait = 8;
    serving = 0;
    in_batch = 0;
    forever begin
      apb_agent agent;
      @(posedge clk_i);
      agent = new(tile_i);
      if (reset_tile == tile_i && probe_armed && probe_tile == tile_i && !rst_ni) begin
        agent.probe_after_reset();
        agent.bring_up("after the tile reset");
      end else if (phase == PhaseTrain && bring_up_round > round) begin
        // The edge that finds a new round counts as the first edge it waits
        round = bring_up_round;
        agent.edges_taken = 1;
        if (map.tile_alive(tile_i)) agent.bring_up("after reset");
      end else if (serving || phase >= PhaseTraffic) begin
        serving = 1;
        if (in_batch || --ops_wait == 0) begin
          bit follow_up;
          follow_up = in_batch;
          in_batch = rst_ni && register_ops.exists(tile_i) && register_ops[tile_i].size() > 0;
          ops_wait = follow_up ? 7 : 8;
          if (in_batch) agent.test_access(register_ops[tile_i].pop_front(), follow_up);
        end
      end
      run_steps(agent);
      if (agent.brought_up) begin
        if (agent.after_reset) tile_in_reset.delete(tile_i);
        else configured++;
      end
    end
  end

endmodule
