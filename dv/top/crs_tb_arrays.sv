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

module crs_tb_macro_array ();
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

  always @(command_epoch) begin
    if (command_array == index || command_array < 0) begin
      case (command_kind)
        ARRAY_FLIP: flip(command_address, command_bit);
        ARRAY_FLIP_ALL: for (int a = 0; a < DEPTH; a++) flip(a, (a * 7 + command_bit) % WIDTH);
        ARRAY_FORGET: begin
          flipped_value.delete();
          corrected_value.delete();
        end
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

bind RM_IHPSG13_1P_2048x64_c2_bm_bist crs_tb_macro_array u_array ();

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
