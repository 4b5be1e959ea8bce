// Proof top: lny_alloc of the small build with links up, reset first

module alloc_top
  import lny_pkg::*;
(
    input logic                                        clk_i,
    input logic                                        rst_ni,
    input occupancy_t    [VcCount-1:0]                 reservation,
    input logic          [PortCount-1:0]               out_ready_i,
    input credit_t       [PortCount-1:0]               credit_i,
    input logic          [PortCount-1:0]               sched_in_mask_i,
    input logic          [PortCount-1:0]               sched_out_mask_i,
    input logic          [PortCount-1:0][VcCount-1:0]  req_valid_i,
    input logic          [PortCount-1:0][VcCount-1:0]  req_spec_i,
    input port_set_t     [PortCount-1:0][VcCount-1:0]  req_port_i,
    input vc_t           [PortCount-1:0][VcCount-1:0]  req_out_vc_i,
    input logic          [PortCount-1:0][VcCount-1:0]  req_last_i,
    input logic          [PortCount-1:0][VcCount-1:0]  req_drop_i,
    input logic          [PortCount-1:0][VcCount-1:0]  req_aged_i
);

  occupancy_t [VcCount-1:0] reservation_q;
  logic [OccBits+2:0] reserved;
  occupancy_t shared_size;

  logic started_q = 1'b0;

  always_ff @(posedge clk_i) started_q <= 1'b1;
  always_ff @(posedge clk_i) reservation_q <= reservation;

  // Reservations fit in the buffer and leave the rest to the pool, as the
  // switch registers hold them
  always_comb begin
    reserved = '0;
    for (int vc = 0; vc < VcCount; vc++) reserved += (OccBits + 3)'(reservation[vc]);
  end

  assign shared_size = occupancy_t'((OccBits + 3)'(BufferFlits) - reserved);

  // The neighbours keep their side: a credit comes back only for a flit
  // that was sent and not yet credited, a request names one output and an
  // existing VC and holds a credit flag, and a head asks only for a VC
  // whose free flag is set or that its input's last packet freed in the
  // previous cycle
  always_comb begin
    if (!started_q) assume (!rst_ni);
    if (started_q) assume (reservation == reservation_q);
    assume (reserved <= (OccBits + 3)'(BufferFlits));
    for (int port = 0; port < PortCount; port++) begin
      assume (!credit_i[port].valid || (int'(credit_i[port].vc) < VcCount &&
                                        u_alloc.occupied[port][credit_i[port].vc] != '0));
    end
    for (int in_port = 0; in_port < PortCount; in_port++) begin
      for (int vc = 0; vc < VcCount; vc++) begin
        logic [PortCount-1:0] port;
        vc_t out_vc;
        logic credit;
        logic ready;
        port   = req_port_i[in_port][vc];
        out_vc = req_out_vc_i[in_port][vc];
        credit = 1'b0;
        ready  = 1'b0;
        for (int out_port = 0; out_port < PortCount; out_port++) begin
          if (port[out_port] && int'(out_vc) < VcCount) begin
            credit |= u_alloc.credit_q[out_port][out_vc];
            ready |= u_alloc.ready_q[out_port][out_vc] ||
                (u_alloc.send_q[in_port] && u_alloc.ending_q[in_port][out_port][out_vc]);
          end
        end
        assume (port != '0 && (port & (port - 1'b1)) == '0 && int'(out_vc) < VcCount);
        assume (!req_valid_i[in_port][vc] ||
                ((port & u_alloc.request_open) != '0 && credit &&
                 (!req_spec_i[in_port][vc] || ready)));
      end
    end
  end

  lny_alloc u_alloc (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .reservation_i     (reservation),
      .shared_size_i     (shared_size),
      .out_ready_i       (out_ready_i),
      .credit_i          (credit_i),
      .reload_i          ('0),
      .reload_occupancy_i('0),
      .link_down_i       ('0),
      .sched_in_mask_i   (sched_in_mask_i),
      .sched_out_mask_i  (sched_out_mask_i),
      .req_valid_i       (req_valid_i),
      .req_spec_i        (req_spec_i),
      .req_port_i        (req_port_i),
      .req_out_vc_i      (req_out_vc_i),
      .req_last_i        (req_last_i),
      .req_drop_i        (req_drop_i),
      .req_aged_i        (req_aged_i),
      .pick_valid_o      (),
      .pick_o            (),
      .grant_o           (),
      .ready_next_o      (),
      .credit_next_o     (),
      .request_open_o    (),
      .adaptive_free_o   (),
      .escape_free_o     (),
      .level_o           ()
  );

endmodule
