// APB requester

class slv_tb_apb;
  virtual slv_tb_ctrl_if vif;
  bit busy;
  int transfers;

  function new(virtual slv_tb_ctrl_if vif);
    this.vif = vif;
    busy = 1'b0;
    transfers = 0;
  endfunction

  function void idle();
    vif.psel = 1'b0;
    vif.penable = 1'b0;
    vif.pwrite = 1'b0;
    vif.paddr = '0;
    vif.pwdata = '0;
  endfunction

  // One transfer; returns the read data and pslverr
  task transfer(input bit write, input bit [APB_ADDR_W-1:0] addr, input bit [APB_DATA_W-1:0] data,
                output bit [APB_DATA_W-1:0] rdata, output bit error);
    int waited;
    while (busy) @(posedge vif.clk);
    busy = 1'b1;
    @(posedge vif.clk);
    vif.psel <= 1'b1;
    vif.penable <= 1'b0;
    vif.pwrite <= write;
    vif.paddr <= addr;
    vif.pwdata <= data;
    @(posedge vif.clk);
    vif.penable <= 1'b1;
    waited = 0;
    do begin
      @(posedge vif.clk);
      waited++;
      if (waited > 1000) begin
        model.error($sformatf("APB transfer to 0x%0h got no pready in 1000 cycles", addr));
        break;
      end
    end while (!vif.pready);
    rdata = vif.prdata;
    error = vif.pslverr;
    vif.psel <= 1'b0;
    vif.penable <= 1'b0;
    transfers++;
    busy = 1'b0;
  endtask

  task write(input bit [APB_ADDR_W-1:0] addr, input bit [APB_DATA_W-1:0] data, output bit error);
    bit [APB_DATA_W-1:0] unused;
    transfer(1'b1, addr, data, unused, error);
  endtask

  task read(input bit [APB_ADDR_W-1:0] addr, output bit [APB_DATA_W-1:0] data, output bit error);
    transfer(1'b0, addr, '0, data, error);
  endtask
endclass
