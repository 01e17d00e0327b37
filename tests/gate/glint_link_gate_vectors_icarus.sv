// glint_link_gate_vectors, the Icarus twin of the module of that name: the
// link monitor's gate-level vectors, read from the file that the model-driven
// RTL run wrote (+VECTORS=<file>). The bench checks the magic word and every
// word it uses, so a missing, short or foreign file fails.
module glint_link_gate_vectors;
  import glint_link_gate_pkg::*;

  logic [LGATE_WORD_BITS-1:0] vector_mem[LGATE_WORDS];
  logic                       loaded;

  initial begin : read_vectors
    string path;
    loaded = 1'b0;
    if (!$value$plusargs("VECTORS=%s", path)) begin
      $display("TEST FAILED");
      $fatal(1, "glint_link_gate_vectors: no +VECTORS=<file>");
    end
    $readmemh(path, vector_mem);
    $display("glint_link_gate_vectors: read %s", path);
    loaded = 1'b1;
  end

endmodule
