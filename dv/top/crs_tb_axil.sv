module crs_tb_axil (
    input  logic        clk,
    output logic        s_axil_awvalid,
    input  logic        s_axil_awready,
    output logic [17:0] s_axil_awaddr,
    output logic [ 2:0] s_axil_awprot,
    output logic        s_axil_wvalid,
    input  logic        s_axil_wready,
    output logic [31:0] s_axil_wdata,
    output logic [ 3:0] s_axil_wstrb,
    input  logic        s_axil_bvalid,
    output logic        s_axil_bready,
    input  logic [ 1:0] s_axil_bresp,
    output logic        s_axil_arvalid,
    input  logic        s_axil_arready,
    output logic [17:0] s_axil_araddr,
    output logic [ 2:0] s_axil_arprot,
    input  logic        s_axil_rvalid,
    output logic        s_axil_rready,
    input  logic [31:0] s_axil_rdata,
    input  logic [ 1:0] s_axil_rresp
);

  // percent of cycles a valid or ready is held back
  int unsigned delay_percent = 30;
  int unsigned delay_max = 4;

  // a reset bumps the epoch, which ends every access in flight
  int unsigned epoch = 0;
  bit aborted = 0;
  bit write_busy = 0;
  bit read_busy = 0;
  longint unsigned last_response_cycle = 0;
  longint unsigned cycle = 0;

  initial begin
    s_axil_awvalid = 0;
    s_axil_awaddr = 0;
    s_axil_awprot = 0;
    s_axil_wvalid = 0;
    s_axil_wdata = 0;
    s_axil_wstrb = 0;
    s_axil_bready = 0;
    s_axil_arvalid = 0;
    s_axil_araddr = 0;
    s_axil_arprot = 0;
    s_axil_rready = 0;
  end

  always @(posedge clk) cycle <= cycle + 1;

  task automatic random_wait();
    int unsigned count = 0;
    while (count < delay_max && $urandom_range(99) < delay_percent) begin
      @(posedge clk);
      count++;
    end
  endtask

  task automatic send_address(input logic [17:0] address, input int unsigned start);
    random_wait();
    s_axil_awvalid <= 1;
    s_axil_awaddr <= address;
    s_axil_awprot <= 3'($urandom);
    do @(posedge clk); while (!s_axil_awready && start == epoch);
    s_axil_awvalid <= 0;
    s_axil_awaddr <= 18'($urandom);
  endtask

  task automatic send_data(input logic [31:0] data, input logic [3:0] strobe, input int unsigned start);
    random_wait();
    s_axil_wvalid <= 1;
    s_axil_wdata <= data;
    s_axil_wstrb <= strobe;
    do @(posedge clk); while (!s_axil_wready && start == epoch);
    s_axil_wvalid <= 0;
    s_axil_wdata <= $urandom;
  endtask

  task automatic write_strobe(input logic [17:0] address, input logic [31:0] data,
                              input logic [3:0] strobe, output logic [1:0] response);
    int unsigned start;
    while (write_busy) @(posedge clk);
    write_busy = 1;
    start = epoch;
    fork
      send_address(address, start);
      send_data(data, strobe, start);
    join
    random_wait();
    s_axil_bready <= 1;
    do @(posedge clk); while (!s_axil_bvalid && start == epoch);
    response = s_axil_bresp;
    aborted = start != epoch;
    s_axil_bready <= 0;
    last_response_cycle = cycle;
    write_busy = 0;
  endtask

  task automatic write(input logic [17:0] address, input logic [31:0] data, output logic [1:0] response);
    write_strobe(address, data, 4'hF, response);
  endtask

  task automatic read(input logic [17:0] address, output logic [31:0] data, output logic [1:0] response);
    int unsigned start;
    while (read_busy) @(posedge clk);
    read_busy = 1;
    start = epoch;
    random_wait();
    s_axil_arvalid <= 1;
    s_axil_araddr <= address;
    s_axil_arprot <= 3'($urandom);
    do @(posedge clk); while (!s_axil_arready && start == epoch);
    s_axil_arvalid <= 0;
    s_axil_araddr <= 18'($urandom);
    random_wait();
    s_axil_rready <= 1;
    do @(posedge clk); while (!s_axil_rvalid && start == epoch);
    data = s_axil_rdata;
    response = s_axil_rresp;
    aborted = start != epoch;
    s_axil_rready <= 0;
    last_response_cycle = cycle;
    read_busy = 0;
  endtask

  // abandon any access in flight, used around a reset of the block
  task automatic abort();
    epoch++;
    s_axil_awvalid <= 0;
    s_axil_wvalid <= 0;
    s_axil_bready <= 0;
    s_axil_arvalid <= 0;
    s_axil_rready <= 0;
  endtask

endmodule
