// =============================================================================
// tb_cpd_est_hold_class.sv : class stream responder for the timeline testbench
// =============================================================================

module tb_cpd_est_hold_class
  import cpd_pkg::*;
(
    input logic            clk,
    input logic            rst_n,
    input int unsigned     valid_percent,
          cpd_class_if.gen stream
);

  // Class and sign are a fixed function of the request and the span, which the
  // checker repeats.
  function automatic cell_class_e class_of(input int unsigned s, input logic [1:0] lmod);
    return cell_class_e'((3 * s + lmod) % 8);
  endfunction

  function automatic logic sign_of(input int unsigned s, input logic [1:0] lmod,
                                   input logic gi128);
    return 1'(((5 * s + 3 * lmod + gi128) >> 1) & 1);
  endfunction

  initial begin
    logic [1:0] lmod;
    logic       gi;
    stream.req_ready = 1'b0;
    stream.valid = 1'b0;
    @(posedge rst_n);
    forever begin
      stream.req_ready <= 1'b1;
      stream.valid     <= 1'b0;
      do @(posedge clk); while (!(stream.req_valid && stream.req_ready));
      lmod = stream.req_lmod;
      gi   = stream.req_gi128;
      stream.req_ready <= 1'b0;
      for (int s = 0; s < SPAN_CELLS; s++) begin
        while ($urandom_range(1, 100) > valid_percent) begin
          stream.valid <= 1'b0;
          @(posedge clk);
        end
        stream.valid <= 1'b1;
        stream.cls   <= class_of(s, lmod);
        stream.sign  <= sign_of(s, lmod, gi);
        stream.span  <= span_t'(s);
        stream.last  <= s == SPAN_CELLS - 1;
        do @(posedge clk); while (!stream.ready);
      end
    end
  end

endmodule
