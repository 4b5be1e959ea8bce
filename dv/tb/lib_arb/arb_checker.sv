// Random requests against one lny_rr_arb width, checked with a pointer model

module arb_checker #(
    parameter int Count = 4
) (
    input  logic clk_i,
    input  logic rst_ni,
    output int   errors_o,
    output int   grants_o
);

  logic [Count-1:0] request;
  logic [Count-1:0] priority_request;
  logic             advance;
  logic [Count-1:0] grant;
  logic             granted;
  int               pointer;
  int               wait_cycles      [Count];

  lny_rr_arb #(
      .Count(Count)
  ) u_arb (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .request_i (request),
      .priority_i(priority_request),
      .advance_i (advance),
      .grant_o   (grant),
      .granted_o (granted)
  );

  // First candidate at or after the pointer
  function automatic logic [Count-1:0] expected_grant(logic [Count-1:0] requests,
                                                      logic [Count-1:0] priorities, int start);
    logic [Count-1:0] candidates;
    candidates = (|(requests & priorities)) ? (requests & priorities) : requests;
    for (int offset = 0; offset < Count; offset++) begin
      if (candidates[(start+offset)%Count]) return Count'(1) << ((start + offset) % Count);
    end
    return '0;
  endfunction

  initial begin
    errors_o = 0;
    grants_o = 0;
    request = '0;
    priority_request = '0;
    advance = 1'b0;
  end

  // Requests stay up until served, as a client would hold them
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pointer = 0;
      request <= '0;
      priority_request <= '0;
      advance <= 1'b0;
      for (int index = 0; index < Count; index++) wait_cycles[index] = 0;
    end else begin
      logic [Count-1:0] next_request;
      logic [Count-1:0] expected;

      expected = expected_grant(request, priority_request, pointer);
      if (grant !== expected || granted !== (|request)) begin
        errors_o++;
        $error("arb %0d: grant %b, expected %b (requests %b, priority %b, pointer %0d)", Count,
               grant, expected, request, priority_request, pointer);
      end

      next_request = request;
      if (advance && granted) begin
        for (int index = 0; index < Count; index++) begin
          if (expected[index]) pointer = (index + 1) % Count;
        end
        next_request = request & ~expected;
        grants_o++;
      end

      // Without priority traffic a holder waits at most Count - 1 grants.
      // Priority traffic restarts the count.
      for (int index = 0; index < Count; index++) begin
        if (request[index] && !(advance && expected[index]) && priority_request == '0) begin
          wait_cycles[index] += (advance && granted) ? 1 : 0;
        end else begin
          wait_cycles[index] = 0;
        end
        if (wait_cycles[index] > Count - 1) begin
          errors_o++;
          $error("arb %0d: requester %0d passed over %0d times", Count, index, wait_cycles[index]);
        end
      end

      for (int index = 0; index < Count; index++) begin
        if (!next_request[index] && $urandom_range(99) < 40) next_request[index] = 1'b1;
      end
      request <= next_request;
      priority_request <= ($urandom_range(99) < 20) ? Count'($urandom()) : '0;
      advance <= ($urandom_range(99) < 70);
    end
  end

endmodule
