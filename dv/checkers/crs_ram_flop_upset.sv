module crs_ram_flop_upset #(
    parameter WIDTH = 64,
    parameter DEPTH = 64
);

  // the array is reached upward through the instance this module is bound into
  task automatic flip_bit(input integer addr, input integer bit_index);
    if (addr < 0 || addr >= DEPTH || bit_index < 0 || bit_index >= WIDTH)
      $error("flip_bit: word %0d bit %0d outside %0dx%0d", addr, bit_index, DEPTH, WIDTH);
    else crs_ram_flop.mem_array[addr][bit_index] = ~crs_ram_flop.mem_array[addr][bit_index];
  endtask

  function automatic logic [WIDTH-1:0] peek(input integer addr);
    return crs_ram_flop.mem_array[addr];
  endfunction

endmodule

bind crs_ram_flop crs_ram_flop_upset #(
    .WIDTH(WIDTH),
    .DEPTH(DEPTH)
) u_upset ();
