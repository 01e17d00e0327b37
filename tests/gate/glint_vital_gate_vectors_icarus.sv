// glint_vital_gate_vectors, the Icarus twin of the module of that name: the
// vital-output driver's gate-level vectors, read from the file that the
// model-driven RTL run wrote (+VECTORS=<file>). The bench checks the magic
// word, so a missing or short file fails the test.
module glint_vital_gate_vectors;
  import glint_vital_gate_pkg::*;

  logic [63:0] vector_mem[VGATE_WORDS];
  logic        loaded;

  initial begin : read_vectors
    string path;
    loaded = 1'b0;
    if (!$value$plusargs("VECTORS=%s", path)) begin
      $display("TEST FAILED");
      $fatal(1, "glint_vital_gate_vectors: no +VECTORS=<file>");
    end
    $readmemh(path, vector_mem);
    $display("glint_vital_gate_vectors: read %s", path);
    loaded = 1'b1;
  end

endmodule
