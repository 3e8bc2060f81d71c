package crs_tb_arrays_pkg;

  // every flop array and macro registers here at time 0
  string array_path[$];
  int array_width[$];
  int array_depth[$];
  bit array_macro[$];

  localparam int ARRAY_FLIP = 0;
  localparam int ARRAY_FLIP_ALL = 1;
  localparam int ARRAY_SCAN = 2;
  localparam int ARRAY_FORGET = 3;
  localparam int ARRAY_WATCH = 4;
  localparam int ARRAY_MEASURE = 5;
  localparam int ARRAY_UNWATCH = 6;

  // a command is taken by the array it names (or by all, for -1) when command_epoch changes
  int command_kind = ARRAY_SCAN;
  int command_array = -1;
  int command_address = 0;
  int command_bit = 0;
  int command_epoch = 0;
  int command_acks = 0;

  // scan results per array: flipped words still holding the flipped value, and words restored exactly
  int unswept[int];
  int restored[int];
  int pending[int];

  // watched macro words, keyed by array * 4096 + address: the reads that found one or two bits differing from
  // the word as it was before its flips or as last written, and the bits differing at the last ARRAY_MEASURE
  int watch_found_ce[int];
  int watch_found_ue[int];
  int watch_found_worse[int];
  int watch_distance[int];

  function automatic int watch_key(int array, int address);
    return array * 4096 + address;
  endfunction

  task automatic post(int kind, int array, int address, int bit_index);
    command_kind = kind;
    command_array = array;
    command_address = address;
    command_bit = bit_index;
    command_acks = 0;
    command_epoch++;
    wait (command_acks == (array < 0 ? array_path.size() : 1));
  endtask

  // TMR copies, with their own commands
  string copy_path[$];
  int copy_width[$];
  logic [64:0] copy_word[int];
  int copy_command_flip = 1;
  int copy_command_index = 0;
  int copy_command_bit = 0;
  int copy_command_epoch = 0;
  int copy_command_acks = 0;

  task automatic post_copy(bit flip, int index, int bit_index);
    copy_command_flip = flip;
    copy_command_index = index;
    copy_command_bit = bit_index;
    copy_command_acks = 0;
    copy_command_epoch++;
    wait (copy_command_acks == (flip ? 1 : copy_path.size()));
  endtask

endpackage

module crs_tb_flop_array #(
    parameter WIDTH = 64,
    parameter DEPTH = 64
) ();
  import crs_tb_arrays_pkg::*;

  int index;
  logic [WIDTH-1:0] flipped_value[int];
  logic [WIDTH-1:0] corrected_value[int];

  initial begin
    index = array_path.size();
    array_path.push_back($sformatf("%m"));
    array_width.push_back(WIDTH);
    array_depth.push_back(DEPTH);
    array_macro.push_back(0);
  end

  task automatic flip(int address, int bit_index);
    corrected_value[address] = crs_ram_flop.mem_array[address];
    crs_ram_flop.u_upset.flip_bit(address, bit_index);
    flipped_value[address] = crs_ram_flop.mem_array[address];
  endtask

  always @(command_epoch) begin
    if (command_array == index || command_array < 0) begin
      case (command_kind)
        ARRAY_FLIP: flip(command_address, command_bit);
        ARRAY_FLIP_ALL: for (int a = 0; a < DEPTH; a++) flip(a, (a * 7 + command_bit) % WIDTH);
        ARRAY_FORGET: begin
          flipped_value.delete();
          corrected_value.delete();
        end
        ARRAY_WATCH, ARRAY_MEASURE, ARRAY_UNWATCH: ;
        default: begin
          int still;
          int exact;
          still = 0;
          exact = 0;
          foreach (flipped_value[a]) begin
            if (crs_ram_flop.mem_array[a] === flipped_value[a]) still++;
            else if (crs_ram_flop.mem_array[a] === corrected_value[a]) exact++;
          end
          unswept[index] = still;
          restored[index] = exact;
          pending[index] = flipped_value.size();
        end
      endcase
      command_acks++;
    end
  end

endmodule

module crs_tb_macro_array (
    input logic clock,
    input logic enable,
    input logic write,
    input logic read,
    input logic [10:0] address,
    input logic [63:0] merged,
    input logic [63:0] stored
);
  import crs_tb_arrays_pkg::*;

  localparam int WIDTH = 64;
  localparam int DEPTH = 2048;

  int index;
  logic [WIDTH-1:0] flipped_value[int];
  logic [WIDTH-1:0] corrected_value[int];

  initial begin
    index = array_path.size();
    array_path.push_back($sformatf("%m"));
    array_width.push_back(WIDTH);
    array_depth.push_back(DEPTH);
    array_macro.push_back(1);
  end

  task automatic flip(int address, int bit_index);
    corrected_value[address] = RM_IHPSG13_1P_2048x64_c2_bm_bist.storage[address];
    RM_IHPSG13_1P_2048x64_c2_bm_bist.flip_bit(address, bit_index);
    flipped_value[address] = RM_IHPSG13_1P_2048x64_c2_bm_bist.storage[address];
  endtask

  // A watched word's reads through the functional port, and its writes, which set the value it is read against.
  // The port is sampled at the falling edge, where the access of the next rising edge is settled and the storage
  // still holds the word that it reads.
  logic [WIDTH-1:0] watched_value[int];

  always @(negedge clock) begin
    if (watched_value.num() != 0 && enable && watched_value.exists(int'(address))) begin
      if (write) begin
        watched_value[int'(address)] = merged;
      end else if (read) begin
        int distance;
        distance = $countones(stored ^ watched_value[int'(address)]);
        if (distance == 1) watch_found_ce[watch_key(index, int'(address))]++;
        else if (distance == 2) watch_found_ue[watch_key(index, int'(address))]++;
        else if (distance > 2) watch_found_worse[watch_key(index, int'(address))]++;
      end
    end
  end

  always @(command_epoch) begin
    if (command_array == index || command_array < 0) begin
      case (command_kind)
        ARRAY_FLIP: flip(command_address, command_bit);
        ARRAY_FLIP_ALL: for (int a = 0; a < DEPTH; a++) flip(a, (a * 7 + command_bit) % WIDTH);
        ARRAY_FORGET: begin
          flipped_value.delete();
          corrected_value.delete();
        end
        ARRAY_WATCH: begin
          watched_value[command_address] = RM_IHPSG13_1P_2048x64_c2_bm_bist.storage[command_address];
          watch_found_ce[watch_key(index, command_address)] = 0;
          watch_found_ue[watch_key(index, command_address)] = 0;
          watch_found_worse[watch_key(index, command_address)] = 0;
        end
        ARRAY_MEASURE:
        foreach (watched_value[a])
          watch_distance[watch_key(index, a)] =
              $countones(RM_IHPSG13_1P_2048x64_c2_bm_bist.storage[a] ^ watched_value[a]);
        ARRAY_UNWATCH: watched_value.delete();
        default: begin
          int still;
          int exact;
          still = 0;
          exact = 0;
          foreach (flipped_value[a]) begin
            if (RM_IHPSG13_1P_2048x64_c2_bm_bist.storage[a] === flipped_value[a]) still++;
            else if (RM_IHPSG13_1P_2048x64_c2_bm_bist.storage[a] === corrected_value[a]) exact++;
          end
          unswept[index] = still;
          restored[index] = exact;
          pending[index] = flipped_value.size();
        end
      endcase
      command_acks++;
    end
  end

endmodule

bind crs_ram_flop crs_tb_flop_array #(
    .WIDTH(WIDTH),
    .DEPTH(DEPTH)
) u_array ();

bind RM_IHPSG13_1P_2048x64_c2_bm_bist crs_tb_macro_array u_array (
    .clock(A_CLK),
    .enable(A_MEN),
    .write(A_WEN),
    .read(A_REN),
    .address(A_ADDR),
    .merged(merged),
    .stored(storage[A_ADDR])
);

module crs_tb_tmr_copy #(
    parameter WIDTH = 32
) ();
  import crs_tb_arrays_pkg::*;

  int index;

  initial begin
    index = copy_path.size();
    copy_path.push_back($sformatf("%m"));
    copy_width.push_back(WIDTH + 1);
  end

  always @(copy_command_epoch) begin
    if (!copy_command_flip) begin
      copy_word[index] = 65'(crs_tmr_copy.word_reg);
      copy_command_acks++;
    end else if (copy_command_index == index) begin
      crs_tmr_copy.word_reg[copy_command_bit] = ~crs_tmr_copy.word_reg[copy_command_bit];
      copy_command_acks++;
    end
  end

endmodule

bind crs_tmr_copy crs_tb_tmr_copy #(.WIDTH(WIDTH)) u_copy_access ();
