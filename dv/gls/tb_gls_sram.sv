// Tile SRAM on the NI's manager port, one burst at a time

`timescale 1ps / 1ps

module tb_gls_sram
  import lny_pkg::*;
(
    input  logic     clk_i,
    input  logic     rst_ni,
    input  axi_req_t req_i,
    output axi_rsp_t rsp_o
);

  typedef enum logic [2:0] {
    StateIdle,
    StateWrite,
    StateAnswer,
    StateRead
  } state_e;

  data_t     memory      [longint];
  state_e    state;
  axi_aw_t   write_burst;
  axi_ar_t   read_burst;
  int        beat;

  function automatic longint beat_address(axi_addr_t base, int index);
    return longint'(base) / StrbBits + index;
  endfunction

  function automatic data_t read_word(longint address);
    return memory.exists(address) ? memory[address] : data_t'(address * 64'h9e37_79b9);
  endfunction

  // Inputs are sampled at the rising edge and outputs change 400 ps later,
  // so that the netlist's hold times are met without delays in the model
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state <= StateIdle;
      beat  <= 0;
      rsp_o <= #400 '0;
    end else begin
      axi_rsp_t next;
      next = rsp_o;
      case (state)
        StateIdle: begin
          next.b_valid = 1'b0;
          next.r_valid = 1'b0;
          if (req_i.aw_valid && rsp_o.aw_ready) begin
            write_burst = req_i.aw;
            beat <= 0;
            state <= StateWrite;
            next.aw_ready = 1'b0;
            next.ar_ready = 1'b0;
            next.w_ready = 1'b1;
          end else if (req_i.ar_valid && rsp_o.ar_ready) begin
            read_burst = req_i.ar;
            beat <= 1;
            state <= StateRead;
            next.aw_ready = 1'b0;
            next.ar_ready = 1'b0;
            next.r_valid = 1'b1;
            next.r.id = req_i.ar.id;
            next.r.resp = RESP_OKAY;
            next.r.data = read_word(beat_address(req_i.ar.addr, 0));
            next.r.last = req_i.ar.len == 0;
          end else begin
            next.aw_ready = 1'b1;
            next.ar_ready = !req_i.aw_valid;
          end
        end

        StateWrite: begin
          if (req_i.w_valid) begin
            data_t word;
            word = read_word(beat_address(write_burst.addr, beat));
            for (int lane = 0; lane < StrbBits; lane++)
              if (req_i.w.strb[lane]) word[8*lane+:8] = req_i.w.data[8*lane+:8];
            memory[beat_address(write_burst.addr, beat)] = word;
            beat <= beat + 1;
            if (req_i.w.last) begin
              if (beat != int'(write_burst.len))
                $error("tb_gls_sram: write burst of %0d beats ends after %0d", write_burst.len + 1,
                       beat + 1);
              state <= StateAnswer;
              next.w_ready = 1'b0;
              next.b_valid = 1'b1;
              next.b.id = write_burst.id;
              next.b.resp = RESP_OKAY;
            end
          end
        end

        StateAnswer: begin
          if (req_i.b_ready) begin
            next.b_valid = 1'b0;
            state <= StateIdle;
          end
        end

        StateRead: begin
          if (req_i.r_ready) begin
            if (rsp_o.r.last) begin
              next.r_valid = 1'b0;
              state <= StateIdle;
            end else begin
              next.r.data = read_word(beat_address(read_burst.addr, beat));
              next.r.last = beat == int'(read_burst.len);
              beat <= beat + 1;
            end
          end
        end

        default: state <= StateIdle;
      endcase
      rsp_o <= #400 next;
    end
  end

endmodule
