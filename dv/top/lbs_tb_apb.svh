// APB4 master tasks

class lbs_tb_apb_driver;
  virtual lbs_tb_apb_if vif;
  string name;
  int unsigned timeout_cycles = 1000;
  int unsigned transfers = 0;

  // Checks that run beside a scenario share the port, one transfer at a time
  semaphore port;

  function new(virtual lbs_tb_apb_if vif, string name);
    this.vif  = vif;
    this.name = name;
    port = new(1);
  endfunction

  task idle();
    vif.psel <= 1'b0;
    vif.penable <= 1'b0;
    vif.pwrite <= 1'b0;
    vif.paddr <= '0;
    vif.pwdata <= '0;
    vif.pstrb <= '0;
    vif.pprot <= '0;
  endtask

  // One transfer; returns the read data and the error response
  task transfer(bit write, logic [15:0] addr, logic [31:0] wdata, logic [3:0] strb,
                output logic [31:0] rdata, output logic slverr);
    int unsigned waited;
    port.get(1);
    vif.psel <= 1'b1;
    vif.penable <= 1'b0;
    vif.pwrite <= write;
    vif.paddr <= addr;
    vif.pwdata <= write ? wdata : 32'h0;
    vif.pstrb <= write ? strb : 4'h0;
    vif.pprot <= 3'b000;
    @(posedge vif.clk);
    vif.penable <= 1'b1;
    waited = 0;
    do begin
      @(posedge vif.clk);
      waited++;
      if (waited > timeout_cycles) begin
        $fatal(1, "%s: no pready within %0d cycles at address %h", name, timeout_cycles, addr);
      end
    end while (vif.pready !== 1'b1);
    rdata  = vif.prdata;
    slverr = vif.pslverr;
    transfers++;
    idle();
    port.put(1);
  endtask

  task write(logic [15:0] addr, logic [31:0] data, bit expect_error = 0);
    logic [31:0] unused;
    logic slverr;
    transfer(1, addr, data, 4'hf, unused, slverr);
    if (slverr !== expect_error) begin
      lbs_tb_log::fail(
          "apb_slverr", $sformatf(
          "%s: write %h to %h gave pslverr %b, expected %b", name, data, addr, slverr, expect_error
          ));
    end
  endtask

  task read(logic [15:0] addr, output logic [31:0] data, input bit expect_error = 0);
    logic slverr;
    transfer(0, addr, 32'h0, 4'h0, data, slverr);
    if (slverr !== expect_error) begin
      lbs_tb_log::fail(
          "apb_slverr", $sformatf(
          "%s: read of %h gave pslverr %b, expected %b", name, addr, slverr, expect_error));
    end
    if (!expect_error && $isunknown(data)) begin
      lbs_tb_log::fail("apb_x", $sformatf("%s: read of %h returned %h", name, addr, data));
    end
  endtask

  task read_check(logic [15:0] addr, logic [31:0] expected, logic [31:0] mask = 32'hffff_ffff);
    logic [31:0] data;
    read(addr, data);
    if ((data & mask) !== (expected & mask)) begin
      lbs_tb_log::fail(
          "apb_data", $sformatf(
          "%s: read of %h gave %h, expected %h (mask %h)", name, addr, data, expected, mask));
    end
  endtask

  // 64-bit counter kept as two words, low word first
  task read64(logic [15:0] addr, output longint unsigned value);
    logic [31:0] low;
    logic [31:0] high;
    read(addr, low);
    read(addr + 16'd4, high);
    value = {high, low};
  endtask
endclass
