// Proof top: lny_ni_tags with 8 tags and free inputs, reset first

module ni_tags_top
  import lny_pkg::*;
#(
    localparam int Tags          = 8,
    localparam int InfoBits      = 2,
    localparam int CompletePorts = 3,
    localparam int TimeoutBits   = 4
) (
    input logic                                       clk_i,
    input logic                                       rst_ni,
    input logic                                       alloc_i,
    input logic      [       IdBits-1:0]              alloc_id_i,
    input logic      [     InfoBits-1:0]              alloc_info_i,
    input logic                                       alloc_network_i,
    input logic      [  TimeoutBits-1:0]              alloc_start_i,
    input issue_t                                     alloc_stamp_i,
    input logic                                       inject_i,
    input logic      [      TagBits-1:0]              inject_tag_i,
    input logic                                       inject_epoch_i,
    input logic                                       inject_ordered_i,
    input logic      [CompletePorts-1:0]              complete_i,
    input logic      [CompletePorts-1:0][TagBits-1:0] complete_tag_i,
    input axi_resp_e [CompletePorts-1:0]              complete_resp_i,
    input logic      [         Tags-1:0]              hold_i,
    input logic                                       take_i,
    input logic                                       sweep_i,
    input logic      [  TimeoutBits-1:0]              now_i,
    input logic      [  TimeoutBits-2:0]              timeout_i
);

  logic started_q = 1'b0;
  logic alloc_ready;
  logic stream_valid;

  always_ff @(posedge clk_i) started_q <= 1'b1;

  // The request and receive paths allocate only a ready tag, inject a tag
  // once after its allocation, name only existing tags and take only a
  // ready response
  always_comb begin
    if (!started_q) assume (!rst_ni);
    assume (!alloc_i || alloc_ready);
    assume (!take_i || stream_valid);
    assume (int'(inject_tag_i) < Tags);
    assume (!inject_i || u_tags.unsent_q[inject_tag_i]);
    for (int port = 0; port < CompletePorts; port++) begin
      assume (int'(complete_tag_i[port]) < Tags);
    end
  end

  lny_ni_tags #(
      .Tags         (Tags),
      .InfoBits     (InfoBits),
      .CompletePorts(CompletePorts),
      .TimeoutBits  (TimeoutBits)
  ) u_tags (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .alloc_i         (alloc_i),
      .alloc_id_i      (alloc_id_i),
      .alloc_info_i    (alloc_info_i),
      .alloc_network_i (alloc_network_i),
      .alloc_start_i   (alloc_start_i),
      .alloc_stamp_i   (alloc_stamp_i),
      .alloc_ready_o   (alloc_ready),
      .alloc_tag_o     (),
      .alloc_gen_o     (),
      .inject_i        (inject_i),
      .inject_tag_i    (inject_tag_i),
      .inject_epoch_i  (inject_epoch_i),
      .inject_ordered_i(inject_ordered_i),
      .complete_i      (complete_i),
      .complete_tag_i  (complete_tag_i),
      .complete_resp_i (complete_resp_i),
      .waiting_o       (),
      .done_o          (),
      .id_o            (),
      .info_o          (),
      .id_live_o       (),
      .gen_o           (),
      .hold_i          (hold_i),
      .stream_valid_o  (stream_valid),
      .stream_tag_o    (),
      .stream_id_o     (),
      .stream_resp_o   (),
      .stream_info_o   (),
      .take_i          (take_i),
      .sweep_i         (sweep_i),
      .now_i           (now_i),
      .timeout_i       (timeout_i),
      .timeout_o       (),
      .timeout_epoch_o (),
      .timeout_ordered_o(),
      .timeout_info_o  (),
      .in_use_o        ()
  );

endmodule
