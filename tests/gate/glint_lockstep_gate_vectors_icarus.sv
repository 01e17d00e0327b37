// glint_lockstep_gate_vectors (Icarus): the lockstep gate-level test's
// vectors, read from the file that the model-driven RTL run wrote
// (+VECTORS=<file>). The bench checks the magic word and every word it uses,
// so a missing, short or foreign file fails the test.
module glint_lockstep_gate_vectors
  import glint_lockstep_gate_pkg::*;
(
    // The same ports as the Verilator version, whose cycle model reads them.
    input logic               clk_i,
    input logic               rst_ni,
    input int unsigned        segment_i,
    input logic               in_valid_i,
    input logic        [ 7:0] in_data_i,
    input logic               out_credit_i,
    input logic               selftest_req_i,
    input logic        [34:0] primary_obs_i,
    input logic        [34:0] shadow_obs_i
);

  logic [LSG_TRACE_W-1:0] vector_mem    [LSG_VECTOR_WORDS];
  // Low from before time 0, whatever the random initial state: the bench
  // waits for it.
  logic                   loaded = 1'b0;

  initial begin : read_vectors
    string path;
    if (!$value$plusargs("VECTORS=%s", path)) begin
      $display("TEST FAILED");
      $fatal(1, "glint_lockstep_gate_vectors: no +VECTORS=<file>");
    end
    $readmemh(path, vector_mem);
    $display("glint_lockstep_gate_vectors: read %s", path);
    loaded = 1'b1;
  end

  // The file already holds what the RTL run noted; the bench compares.
  function automatic void note_length(input int unsigned segment, input int unsigned length);
  endfunction

  function automatic void note_corruption(input int unsigned cycle);
  endfunction

  function automatic void finish_vectors();
  endfunction

endmodule
