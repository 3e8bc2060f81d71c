package crs_tb_mem_ids_pkg;

  // every SECDED wrapper and every flop array registers its path at time 0
  string wrapper_path[$];
  int wrapper_id[$];
  string flop_path[$];
  int flop_width[$];
  int flop_depth[$];

  // writes seen to one word of a memory, so that a flip can follow a write and meet the next read
  int watch_memory = -1;
  int watch_address = 0;
  int watch_writes = 0;

  // a memory's writes and one word's user reads and writes, seen at the wrapper's ports. The last
  // traced write is kept as one value, because the simulator may reorder the statements of several
  // wrappers' monitors within a cycle, and two separate fields could then name one wrapper with
  // the address of another that wrote in the same cycle (the 9/7 sample array and a queue bank).
  typedef struct packed {
    int wrapper;
    int address;
  } trace_write_t;

  int trace_memory = -1;
  int trace_writes = 0;
  trace_write_t trace_last = '{wrapper: -1, address: 0};
  int target_wrapper = -1;
  int target_address = 0;
  int target_reads = 0;
  int target_writes = 0;

  // user reads of watched words, keyed by memory identifier * 4096 + address
  int watched_user_reads[int];

  int command_flop = -1;
  int command_address = 0;
  int command_bit = 0;
  int command_epoch = 0;
  int command_acks = 0;

  function automatic bit starts_with(string text, string prefix);
    return text.len() >= prefix.len() && text.substr(0, prefix.len() - 1) == prefix;
  endfunction

  // the flop array behind the wrapper of a memory identifier, -1 when there is none or more than one
  function automatic int flop_of_memory(int memory);
    int found = -1;
    int count = 0;
    foreach (wrapper_id[w]) begin
      if (wrapper_id[w] != memory) continue;
      foreach (flop_path[f]) begin
        if (starts_with(flop_path[f], {wrapper_path[w], "."})) begin
          found = f;
          count++;
        end
      end
    end
    return count == 1 ? found : -1;
  endfunction

  function automatic int memory_depth(int memory);
    int f = flop_of_memory(memory);
    return f < 0 ? 0 : flop_depth[f];
  endfunction

  function automatic int memory_width(int memory);
    int f = flop_of_memory(memory);
    return f < 0 ? 0 : flop_width[f];
  endfunction

  // flip one stored bit between clock edges; returns 0 when the memory is not found
  task automatic flip(int memory, int address, int bit_index, output bit done);
    int f = flop_of_memory(memory);
    done = 0;
    if (f < 0 || address >= flop_depth[f] || bit_index >= flop_width[f]) return;
    command_flop = f;
    command_address = address;
    command_bit = bit_index;
    command_acks = 0;
    command_epoch++;
    wait (command_acks == 1);
    done = 1;
  endtask

  // the one flop array below a wrapper, -1 when there is none or more than one
  function automatic int flop_of_wrapper(int wrapper);
    int found = -1;
    int count = 0;
    foreach (flop_path[f]) begin
      if (starts_with(flop_path[f], {wrapper_path[wrapper], "."})) begin
        found = f;
        count++;
      end
    end
    return count == 1 ? found : -1;
  endfunction

  // flip one stored bit of the flop array below a wrapper, between clock edges
  task automatic flip_wrapper(int wrapper, int address, int bit_index, output bit done);
    int f = flop_of_wrapper(wrapper);
    done = 0;
    if (f < 0 || address >= flop_depth[f] || bit_index >= flop_width[f]) return;
    command_flop = f;
    command_address = address;
    command_bit = bit_index;
    command_acks = 0;
    command_epoch++;
    wait (command_acks == 1);
    done = 1;
  endtask

  function automatic void list_memories();
    foreach (wrapper_id[w])
      $display("memory %0d: %s, flop array %0d", wrapper_id[w], wrapper_path[w], flop_of_memory(wrapper_id[w]));
  endfunction

endpackage

module crs_tb_mem_id #(
    parameter MEM_ID = 0,
    parameter ADDR_W = 1
) (
    input logic clk,
    input logic wr_valid,
    input logic [ADDR_W-1:0] wr_addr,
    input logic rd_valid,
    input logic [ADDR_W-1:0] rd_addr
);
  import crs_tb_mem_ids_pkg::*;

  int index;

  always @(posedge clk) begin
    if (watch_memory == MEM_ID && wr_valid && int'(wr_addr) == watch_address) watch_writes++;
    if (trace_memory == MEM_ID && wr_valid) begin
      trace_writes++;
      trace_last = '{wrapper: index, address: int'(wr_addr)};
    end
    if (target_wrapper == index && rd_valid && int'(rd_addr) == target_address) target_reads++;
    if (rd_valid && watched_user_reads.num() != 0 && watched_user_reads.exists(MEM_ID * 4096 + int'(rd_addr)))
      watched_user_reads[MEM_ID*4096+int'(rd_addr)]++;
    if (target_wrapper == index && wr_valid && int'(wr_addr) == target_address) target_writes++;
  end

  // %m may name a block inside this instance, so the path is cut at the instance name
  initial begin
    automatic string path = $sformatf("%m");
    automatic int cut = path.len();
    for (int i = 0; i + 9 <= path.len(); i++) if (path.substr(i, i + 8) == ".u_mem_id") cut = i;
    index = wrapper_path.size();
    wrapper_path.push_back(path.substr(0, cut - 1));
    wrapper_id.push_back(MEM_ID);
  end

endmodule

module crs_tb_flop_access #(
    parameter WIDTH = 64,
    parameter DEPTH = 64
) ();
  import crs_tb_mem_ids_pkg::*;

  int index;

  initial begin
    index = flop_path.size();
    flop_path.push_back($sformatf("%m"));
    flop_width.push_back(WIDTH);
    flop_depth.push_back(DEPTH);
  end

  always @(command_epoch) begin
    if (command_flop == index) begin
      crs_ram_flop.u_upset.flip_bit(command_address, command_bit);
      command_acks++;
    end
  end

endmodule

bind crs_ram_secded crs_tb_mem_id #(
    .MEM_ID(MEM_ID),
    .ADDR_W(ADDR_W)
) u_mem_id (
    .clk(clk),
    .wr_valid(wr_valid),
    .wr_addr(wr_addr),
    .rd_valid(rd_valid),
    .rd_addr(rd_addr)
);

bind crs_ram_flop crs_tb_flop_access #(
    .WIDTH(WIDTH),
    .DEPTH(DEPTH)
) u_flop_access ();
