// APB4 manager agent

class frb_tb_apb_manager;
  virtual frb_tb_apb_if vif;
  int errors;
  int last_wait;

  function new(virtual frb_tb_apb_if vif);
    this.vif = vif;
  endfunction

  task start();
    vif.psel <= 1'b0;
    vif.penable <= 1'b0;
    vif.pwrite <= 1'b0;
    vif.paddr <= '0;
    vif.pwdata <= '0;
    vif.pstrb <= '0;
    vif.pprot <= '0;
  endtask

  // Run one transfer and count the wait states
  task transfer(input bit write, input logic [APB_ADDR_W-1:0] addr,
                input logic [APB_DATA_W-1:0] wdata, input logic [3:0] strb,
                output logic [APB_DATA_W-1:0] rdata, output bit slverr);
    @(posedge vif.clk);
    vif.psel <= 1'b1;
    vif.penable <= 1'b0;
    vif.pwrite <= write;
    vif.paddr <= addr;
    vif.pwdata <= wdata;
    vif.pstrb <= write ? strb : 4'h0;
    @(posedge vif.clk);
    vif.penable <= 1'b1;
    last_wait = 0;
    forever begin
      @(posedge vif.clk);
      if (vif.pready) break;
      last_wait++;
    end
    rdata  = vif.prdata;
    slverr = vif.pslverr;
    vif.psel <= 1'b0;
    vif.penable <= 1'b0;
    last_progress = now();
  endtask

  task write(input logic [APB_ADDR_W-1:0] addr, input logic [APB_DATA_W-1:0] data,
             output bit slverr);
    logic [APB_DATA_W-1:0] unused;
    transfer(1, addr, data, 4'hf, unused, slverr);
  endtask

  task read(input logic [APB_ADDR_W-1:0] addr, output logic [APB_DATA_W-1:0] data,
            output bit slverr);
    transfer(0, addr, '0, 4'h0, data, slverr);
  endtask

  task write_strb(input logic [APB_ADDR_W-1:0] addr, input logic [APB_DATA_W-1:0] data,
                  input logic [3:0] strb, output bit slverr);
    logic [APB_DATA_W-1:0] unused;
    transfer(1, addr, data, strb, unused, slverr);
  endtask

  // Write a register that must take the value
  task write_ok(input logic [APB_ADDR_W-1:0] addr, input logic [APB_DATA_W-1:0] data);
    bit slverr;
    write(addr, data, slverr);
    if (slverr) begin
      errors++;
      $error("apb: write of %08h to %03h refused with PSLVERR", data, addr);
    end
  endtask

  task read_ok(input logic [APB_ADDR_W-1:0] addr, output logic [APB_DATA_W-1:0] data);
    bit slverr;
    read(addr, data, slverr);
    if (slverr) begin
      errors++;
      $error("apb: read of %03h refused with PSLVERR", addr);
    end
  endtask
endclass
