// APB3 master BFM of the diagnostic companions' benches: drives a slave's APB
// inputs from flops on clk_i, one transfer per apb_write or apb_read call (a
// setup and an access cycle, waiting in the access cycle for PREADY), and
// checks the slave's side of the protocol in every cycle.
module glint_apb_master_bfm #(
    parameter int unsigned ADDR_WIDTH    = 8,
    // cycles the access phase may wait for PREADY before the test fails
    parameter int unsigned READY_TIMEOUT = 16
) (
    input  logic                  clk_i,
    input  logic                  rst_ni,
    output logic                  psel_o,
    output logic                  penable_o,
    output logic                  pwrite_o,
    output logic [ADDR_WIDTH-1:0] paddr_o,
    output logic [          31:0] pwdata_o,
    input  logic [          31:0] prdata_i,
    input  logic                  pready_i,
    input  logic                  pslverr_i
);
  // A transfer asked for in the time step in which the previous one ended
  // starts its setup cycle at once, with no idle cycle between; otherwise
  // PSEL is low for at least one cycle between transfers.
  bit              back_to_back;
  // transfers completed, and those lost to a reset, across resets
  int unsigned     transfers;
  int unsigned     lost_transfers;
  // protocol errors of the slave seen so far
  int unsigned     error_count;
  // the setup cycle of the latest transfer and its access cycles, counted
  // in clock edges since time 0, for the benches' latency figures (read by
  // hierarchical reference, which the linter does not count)
  longint unsigned edge_count;
  /* verilator lint_off UNUSEDSIGNAL */
  longint unsigned last_setup_edge;
  longint unsigned last_ready_edge;
  /* verilator lint_on UNUSEDSIGNAL */

  // the end of the latest transfer, for back_to_back: its time and its
  // number, and the number of the latest end a transfer followed at once
  time             last_end_time;
  int unsigned     end_serial;
  int unsigned     followed_serial;
  bit              busy;

  // The select and enable flops; in reset the slave's outputs return to 0,
  // the transfer is lost and PSEL and PENABLE go low at once.
  logic            psel_q;
  logic            penable_q;

  assign psel_o    = psel_q && rst_ni;
  assign penable_o = penable_q && rst_ni;

  initial begin
    back_to_back = 1'b0;
    transfers = 0;
    lost_transfers = 0;
    error_count = 0;
    edge_count = 0;
    last_setup_edge = 0;
    last_ready_edge = 0;
    last_end_time = 0;
    end_serial = 0;
    followed_serial = 0;
    busy = 1'b0;
    psel_q = 1'b0;
    penable_q = 1'b0;
    pwrite_o = 1'b0;
    paddr_o = '0;
    pwdata_o = 32'h0;
  end

  always @(posedge clk_i) edge_count <= edge_count + 1;

  task automatic set_back_to_back(input bit on);
    back_to_back = on;
  endtask

  // One transfer. data is PRDATA as sampled in the cycle PREADY is high (0
  // for a write), slverr is PSLVERR then; a transfer lost to a reset
  // returns slverr 1 and data 0.
  task automatic transfer(input bit write, input logic [ADDR_WIDTH-1:0] addr,
                          input logic [31:0] wdata, output logic [31:0] rdata, output logic slverr);
    int unsigned waited;
    if (busy) $fatal(1, "glint_apb_master_bfm: two transfers at once");
    busy = 1'b1;
    // The setup cycle begins at an edge: this one if the previous transfer
    // ended in this very time step and back_to_back is on, else the next.
    if (back_to_back && transfers != 0 && last_end_time == $time) followed_serial = end_serial;
    else @(posedge clk_i);
    rdata  = '0;
    slverr = 1'b1;
    if (!rst_ni) begin
      lost_transfers++;
      psel_q <= 1'b0;
      penable_q <= 1'b0;
      busy = 1'b0;
      return;
    end
    psel_q    <= 1'b1;
    penable_q <= 1'b0;
    pwrite_o  <= write;
    paddr_o   <= addr;
    pwdata_o  <= write ? wdata : 32'h0;
    last_setup_edge = edge_count;
    @(posedge clk_i);
    if (!rst_ni) begin
      lost_transfers++;
      psel_q <= 1'b0;
      penable_q <= 1'b0;
      busy = 1'b0;
      return;
    end
    penable_q <= 1'b1;
    waited = 0;
    forever begin
      @(posedge clk_i);
      if (!rst_ni) begin
        lost_transfers++;
        psel_q <= 1'b0;
        penable_q <= 1'b0;
        busy = 1'b0;
        return;
      end
      if (pready_i === 1'b1) break;
      waited++;
      if (waited >= READY_TIMEOUT) begin
        $error("glint_apb_master_bfm: no PREADY within %0d access cycles at address %0h",
               READY_TIMEOUT, addr);
        $display("TEST FAILED");
        $fatal(1, "glint_apb_master_bfm: PREADY timeout");
      end
    end
    rdata = write ? 32'h0 : prdata_i;
    slverr = pslverr_i;
    last_ready_edge = edge_count;
    transfers++;
    last_end_time = $time;
    end_serial++;
    busy = 1'b0;
    // PSEL and PENABLE fall at this edge unless a back-to-back transfer
    // starts its setup cycle here; one nonblocking assignment per flop and
    // time step, so that no two of them race.
    if (back_to_back) begin
      fork
        begin
          int unsigned serial;
          serial = end_serial;
          // the caller's next transfer, if any, runs before this in the step
          /* verilator lint_off ZERODLY */
          #0;
          /* verilator lint_on ZERODLY */
          if (followed_serial != serial) begin
            psel_q    <= 1'b0;
            penable_q <= 1'b0;
          end
        end
      join_none
    end else begin
      psel_q    <= 1'b0;
      penable_q <= 1'b0;
    end
  endtask

  task automatic apb_write(input logic [ADDR_WIDTH-1:0] addr, input logic [31:0] data,
                           output logic slverr);
    logic [31:0] unused_rdata;
    transfer(1'b1, addr, data, unused_rdata, slverr);
  endtask

  task automatic apb_read(input logic [ADDR_WIDTH-1:0] addr, output logic [31:0] data,
                          output logic slverr);
    transfer(1'b0, addr, 32'h0, data, slverr);
  endtask

  // The slave's side of the protocol, on the values of the cycle that each
  // edge ends: PREADY only in an access cycle, PSLVERR only with PREADY,
  // PRDATA and PSLVERR known whenever PREADY is high.
  always @(posedge clk_i) begin
    if (rst_ni === 1'b1 && edge_count != 0) begin
      if (pready_i === 1'b1 && !(psel_o === 1'b1 && penable_o === 1'b1)) begin
        error_count <= error_count + 1;
        $error("glint_apb_master_bfm: PREADY outside an access cycle");
      end
      if (pslverr_i === 1'b1 && pready_i !== 1'b1) begin
        error_count <= error_count + 1;
        $error("glint_apb_master_bfm: PSLVERR without PREADY");
      end
      if (pready_i === 1'b1 && ($isunknown(prdata_i) || $isunknown(pslverr_i))) begin
        error_count <= error_count + 1;
        $error("glint_apb_master_bfm: PRDATA %h or PSLVERR %b unknown with PREADY", prdata_i,
               pslverr_i);
      end
      if ($isunknown(pready_i)) begin
        error_count <= error_count + 1;
        $error("glint_apb_master_bfm: PREADY unknown");
      end
    end
  end

endmodule
