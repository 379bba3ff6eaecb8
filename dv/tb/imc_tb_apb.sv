module imc_tb_apb (
  input  logic        clk,
  input  logic        rst_n,
  output logic        apb_psel,
  output logic        apb_penable,
  output logic        apb_pwrite,
  output logic [11:0] apb_paddr,
  output logic [31:0] apb_pwdata,
  output logic [3:0]  apb_pstrb,
  output logic [2:0]  apb_pprot,
  input  logic [31:0] apb_prdata,
  input  logic        apb_pready,
  input  logic        apb_pslverr
);

  int unsigned errors;
  int unsigned max_wait = 64;
  semaphore bus = new(1);

  initial begin
    apb_psel = 1'b0;
    apb_penable = 1'b0;
    apb_pwrite = 1'b0;
    apb_paddr = '0;
    apb_pwdata = '0;
    apb_pstrb = '0;
    apb_pprot = '0;
  end

  task automatic transfer(input bit write, input logic [11:0] addr, input logic [31:0] wdata,
                          input logic [3:0] strb, output logic [31:0] rdata,
                          output logic slverr);
    int unsigned waited;
    bus.get(1);
    @(posedge clk);
    apb_psel <= 1'b1;
    apb_penable <= 1'b0;
    apb_pwrite <= write;
    apb_paddr <= addr;
    apb_pwdata <= wdata;
    apb_pstrb <= write ? strb : 4'h0;
    @(posedge clk);
    apb_penable <= 1'b1;
    waited = 0;
    do begin
      @(posedge clk);
      waited++;
    end while (!apb_pready && waited < max_wait);
    if (!apb_pready) begin
      errors++;
      $error("apb: no PREADY within %0d cycles at 0x%0h", max_wait, addr);
    end
    rdata = apb_prdata;
    slverr = apb_pslverr;
    apb_psel <= 1'b0;
    apb_penable <= 1'b0;
    bus.put(1);
  endtask

  task automatic write(input logic [11:0] addr, input logic [31:0] data,
                       output logic slverr);
    logic [31:0] unused;
    transfer(1'b1, addr, data, 4'hf, unused, slverr);
  endtask

  task automatic read(input logic [11:0] addr, output logic [31:0] data,
                      output logic slverr);
    transfer(1'b0, addr, 32'h0, 4'h0, data, slverr);
  endtask

endmodule
