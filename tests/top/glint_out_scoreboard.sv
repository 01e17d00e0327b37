// glint_out_scoreboard: compares every flit on glint-solver's output channel,
// in order, with the reference model's pushes that the retire monitor queues.
module glint_out_scoreboard
  import glint_top_env_pkg::*;
(
    input logic       clk_i,
    input logic       rst_ni,
    input logic       out_valid_i,
    input logic [7:0] out_data_i
);

  initial begin
    forever begin
      @(posedge clk_i);
      if (rst_ni === 1'b1 && out_valid_i === 1'b1) begin
        if (expected_q.size() == 0) begin
          report_error($sformatf("output flit %h with no model push outstanding", out_data_i));
        end else begin
          if (out_data_i !== expected_q[0]) begin
            report_error($sformatf("output flit %h, model pushed %h", out_data_i, expected_q[0]));
          end
          void'(expected_q.pop_front());
          matched_q.push_back(out_data_i);
        end
      end
    end
  end

endmodule
