// APB4 requester

class tb_apb_driver;
  virtual tb_apb_if vif;
  int               max_wait = 3;

  // Tests whose threads share the bus set shared. Other tests take no lock,
  // because waiting on it reorders the testbench threads and with them the
  // random stream of every seed.
  bit               shared;
  semaphore         bus      = new(1);

  // Accepted MISS_CAP writes of each context, for the completion bound
  longint           cap_cycle[NumCtx][$];
  int               cap_value[NumCtx][$];

  function new(virtual tb_apb_if vif);
    this.vif = vif;
  endfunction

  function void drive_idle();
    vif.psel = 1'b0;
    vif.penable = 1'b0;
    vif.pwrite = 1'b0;
    vif.paddr = '0;
    vif.pwdata = '0;
    vif.pstrb = '0;
    vif.pprot = '0;
  endfunction

  task automatic access (bit write, logic [15:0] addr, logic [31:0] wdata, logic [3:0] strb,
                         output logic [31:0] rdata, output bit slverr);
    int waits = 0;
    if (shared) bus.get(1);
    @(posedge vif.clk);
    #1;
    vif.psel = 1'b1;
    vif.penable = 1'b0;
    vif.pwrite = write;
    vif.paddr = addr;
    vif.pwdata = write ? wdata : $urandom;
    vif.pstrb = write ? strb : 4'b0;
    vif.pprot = 3'($urandom);
    @(posedge vif.clk);
    #1;
    vif.penable = 1'b1;
    forever begin
      #7;
      if (vif.pready === 1'b1) break;
      if (vif.pready !== 1'b0) tb_error($sformatf("APB pready unknown at %h", addr));
      waits++;
      if (waits > max_wait) begin
        tb_error($sformatf("APB access to %h took more than %0d wait states", addr, max_wait));
        break;
      end
      @(posedge vif.clk);
      #1;
    end
    rdata  = vif.prdata;
    slverr = vif.pslverr;
    if ($isunknown(slverr)) tb_error($sformatf("APB pslverr unknown at %h", addr));
    if (!write && $isunknown(rdata)) tb_error($sformatf("APB read data unknown at %h", addr));
    @(posedge vif.clk);
    #1;
    drive_idle();
    if (shared) bus.put(1);
  endtask

  task automatic write(logic [15:0] addr, logic [31:0] data, output bit slverr,
                       input logic [3:0] strb = 4'hF);
    logic [31:0] unused;
    access (1'b1, addr, data, strb, unused, slverr);
    if (!slverr && strb[0] && addr[15:12] == 4'h1 && addr[7:0] == 8'h50) begin
      cap_cycle[addr[11:8]].push_back(longint'(cycle));
      cap_value[addr[11:8]].push_back(int'(data[5:0]));
    end
  endtask

  task automatic read(logic [15:0] addr, output logic [31:0] data, output bit slverr);
    access (1'b0, addr, '0, '0, data, slverr);
  endtask
endclass
