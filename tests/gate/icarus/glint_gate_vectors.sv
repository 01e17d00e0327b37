// glint_gate_vectors (Icarus): the gate-level test's vectors, read from the
// file that the model-driven RTL run wrote (+VECTORS=<file>). The bench checks
// the magic word, so a missing or short file fails the test.
module glint_gate_vectors;
  import glint_gate_pkg::*;

  logic [15:0] vector_mem[GATE_VECTOR_WORDS];
  logic        loaded;

  initial begin : read_vectors
    string path;
    loaded = 1'b0;
    if (!$value$plusargs("VECTORS=%s", path)) begin
      $display("TEST FAILED");
      $fatal(1, "glint_gate_vectors: no +VECTORS=<file>");
    end
    $readmemh(path, vector_mem);
    $display("glint_gate_vectors: read %s", path);
    loaded = 1'b1;
  end

endmodule
