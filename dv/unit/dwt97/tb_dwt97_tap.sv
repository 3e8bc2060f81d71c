package tb_dwt97_pkg;

  // every flop array of the build registers here at time 0 with its path and shape
  string ram_path[$];
  int ram_width[$];
  int ram_depth[$];

  // one flip request at a time, taken by the array's tap on the next falling edge
  int request_ram = -1;
  int request_word = 0;
  int request_bits[2];
  int request_count = 0;

  // words holding a flip, keyed by ram * 65536 + word, cleared by the tap when the word is rewritten
  bit flipped[int];

  function automatic int register_ram(string path, int width, int depth);
    ram_path.push_back(path);
    ram_width.push_back(width);
    ram_depth.push_back(depth);
    return ram_path.size() - 1;
  endfunction

endpackage

// bound into every crs_ram_flop, reaches the array upward as the shared upset module does
module tb_dwt97_tap #(
    parameter WIDTH = 64,
    parameter DEPTH = 64
);

  int id = -1;
  logic [WIDTH-1:0] held[int];

  initial id = tb_dwt97_pkg::register_ram($sformatf("%m"), WIDTH, DEPTH);

  always @(negedge tb_dwt97.clk) begin
    int key;
    int gone[$];

    // a stored word that no longer holds the flipped value was written, so it is clean again
    foreach (held[word]) if (crs_ram_flop.mem_array[word] != held[word]) gone.push_back(word);
    foreach (gone[i]) begin
      held.delete(gone[i]);
      tb_dwt97_pkg::flipped.delete(id * 65536 + gone[i]);
    end

    if (tb_dwt97_pkg::request_ram == id) begin
      for (int i = 0; i < tb_dwt97_pkg::request_count; i++)
      crs_ram_flop.u_upset.flip_bit(tb_dwt97_pkg::request_word, tb_dwt97_pkg::request_bits[i]);
      key = id * 65536 + tb_dwt97_pkg::request_word;
      held[tb_dwt97_pkg::request_word] = crs_ram_flop.mem_array[tb_dwt97_pkg::request_word];
      tb_dwt97_pkg::flipped[key] = 1'b1;
      tb_dwt97_pkg::request_ram = -1;
    end
  end

endmodule

bind crs_ram_flop tb_dwt97_tap #(
    .WIDTH(WIDTH),
    .DEPTH(DEPTH)
) u_dwt97_tap ();
