// Code-store model: an asynchronous 256-byte program store on the code bus.
// It drives a fresh random byte while psen_n_i is high, so that a core that
// samples code_i outside a fetch sees garbage, and flags any fetch whose
// upper address bits are not zero.
module glint_code_store (
    input  logic        clk_i,
    input  logic [14:0] address_i,
    input  logic        psen_n_i,
    output logic [ 7:0] code_o
);
  localparam int unsigned STORE_BYTES = 256;
  localparam bit [7:0] EMPTY_FILL = 8'hA5;  // an illegal opcode
  // keeps the garbage stream apart from the channel BFMs' on one bench seed
  localparam bit [31:0] SEED_SALT = 32'hC0DE_E003;

  bit [7:0] store[STORE_BYTES];
  logic [7:0] garbage_q;
  int unsigned error_count;
  bit report_on;
  // The model's own stream, made by set_seed() or, failing that, from the
  // simulator's seed at the first draw. No initial block touches it, so a
  // set_seed() at time 0 holds whichever initial block runs first.
  glint_tb_pkg::glint_rng rng;
  // The address check waits for the first cycle with psen_n_i high: before
  // the core's reset has taken effect its outputs are random.
  bit check_armed;

  initial begin
    foreach (store[i]) store[i] = EMPTY_FILL;
    error_count = 0;
    report_on   = 1'b1;
    check_armed = 1'b0;
  end

  task automatic load(input bit [7:0] image[256]);
    foreach (store[i]) store[i] = image[i];
  endtask

  // $error fails the run, yet a test that provokes a bad fetch on purpose
  // must pass; errors() keeps counting while the message is off.
  task automatic report_errors(input bit on);
    report_on = on;
  endtask

  // A bench seed must reproduce the garbage whatever the simulator's own
  // seed and whatever other processes draw; without one it follows the
  // simulator's seed.
  task automatic set_seed(input int unsigned seed);
    rng = new(seed ^ SEED_SALT);
  endtask

  function automatic bit [7:0] draw_garbage();
    if (rng == null) rng = new($urandom);
    return 8'(rng.next());
  endfunction

  function automatic int unsigned errors();
    return error_count;
  endfunction

  assign code_o = psen_n_i ? garbage_q : store[address_i[7:0]];

  always @(posedge clk_i) begin
    garbage_q <= draw_garbage();
    if (psen_n_i) check_armed <= 1'b1;
    if (check_armed && !psen_n_i && address_i[14:8] != '0) begin
      error_count <= error_count + 1;
      if (report_on) begin
        $error("glint_code_store: fetch at address %04h, above the 256-byte store", address_i);
      end
    end
  end

endmodule
