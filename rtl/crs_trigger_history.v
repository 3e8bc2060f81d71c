`include "crs_defs.vh"

module crs_trigger_history (
    input                       clk,
    input                       rst_n,
    input                       hit_valid,
    input                       hit_wd,
    input                       hit_frame_error,
    input                       hit_ue,
    input                       first,
    input      [`CRS_SEQ_W-1:0] hit_seq,
    input      [`CRS_SEQ_W-1:0] hit_first_ws,
    input      [`CRS_SEQ_W-1:0] cand_ws,
    input      [          11:0] window_w,
    input      [           3:0] cfg_hp_shift,
    input                       check_fail,
    output                      check_bad,
    output                      frame_error_now,
    output                      ue_now,
    output     [           1:0] prior_error_new,
    output     [           1:0] prior_ue_new
);

  localparam SEQ_W = `CRS_SEQ_W;

  reg             frame_error_valid_reg;
  reg [SEQ_W-1:0] frame_error_seq_reg;
  reg             window_error_reg;
  reg             window_ue_reg;
  reg             ue_valid_reg;
  reg [SEQ_W-1:0] ue_until_reg;
  reg [SEQ_W-1:0] ue_span_reg;

  // a frame start reports the frame before it, a watchdog close the frame it closed
  assign frame_error_now = (hit_valid || hit_wd) && hit_frame_error;
  assign ue_now = hit_valid && hit_ue;

  wire frame_error_valid_next = frame_error_valid_reg || frame_error_now;
  wire [SEQ_W-1:0] frame_error_seq = hit_wd ? hit_seq : hit_seq - 1'b1;
  wire [SEQ_W-1:0] frame_error_seq_next = frame_error_now ? frame_error_seq : frame_error_seq_reg;
  // A failed check of the history marks an FE_UE span from the current frame, as an FE_UE of
  // the front end would, so a window the lost history could have flagged is flagged.
  wire ue_mark = ue_now || check_fail;
  wire ue_valid_next = ue_valid_reg || ue_mark;
  wire [SEQ_W-1:0] ue_until_next = ue_mark ? hit_seq + ue_span_reg : ue_until_reg;
  wire window_error_next;
  wire window_ue_next;
  reg history_parity_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      frame_error_valid_reg <= 1'b0;
      frame_error_seq_reg   <= {SEQ_W{1'b0}};
      ue_valid_reg          <= 1'b0;
      ue_until_reg          <= {SEQ_W{1'b0}};
      ue_span_reg           <= {{(SEQ_W - 4) {1'b0}}, 4'd8};
      window_error_reg      <= 1'b0;
      window_ue_reg         <= 1'b0;
      history_parity_reg    <= 1'b0;
    end else begin
      history_parity_reg    <= window_error_next ^ window_ue_next ^
          (^{frame_error_valid_next, frame_error_seq_next, ue_valid_next, ue_until_next});
      frame_error_valid_reg <= frame_error_valid_next;
      frame_error_seq_reg   <= frame_error_seq_next;
      window_error_reg      <= window_error_next;
      window_ue_reg         <= window_ue_next;
      ue_valid_reg          <= ue_valid_next;
      ue_until_reg          <= ue_until_next;
      ue_span_reg           <= {{(SEQ_W - 1) {1'b0}}, 1'b1} << ({1'b0, cfg_hp_shift} + 5'd3);
    end
  end

  // Errors before the take that fall in the new window are set in its flags a cycle later. They
  // are found from both window starts, and the slot keeps both, so that neither the voted start
  // nor the late choice of the start is in front of a subtraction.
  // An offset a - b - 1 + carry_in below a limit under 2^12, with the offset's upper part tested
  // for zero by comparing upper parts instead of by a full-width subtraction.
  function offset_below;
    input [SEQ_W-1:0] a;
    input [SEQ_W-1:0] b;
    input carry_in;
    input [11:0] limit;
    reg [12:0] low;
    begin
      low = {1'b0, a[11:0]} + {1'b0, ~b[11:0]} + {12'd0, carry_in};
      offset_below = (b[31:12] == (low[12] ? a[31:12] : a[31:12] - 20'd1)) && (low[11:0] < limit);
    end
  endfunction

  wire [SEQ_W-1:0] window_starts[0:1];

  assign window_starts[0] = cand_ws;
  assign window_starts[1] = hit_first_ws;

  wire [1:0] error_in_window;
  wire       frame_in_window;

  genvar source;
  generate
    for (source = 0; source < 2; source = source + 1) begin : g_prior
      wire error_closed = offset_below(hit_seq, window_starts[source], 1'b1, window_w);
      wire error_before = offset_below(hit_seq, window_starts[source], 1'b0, window_w);

      assign error_in_window[source] = frame_error_now && (hit_wd ? error_closed : error_before);
      if (source == 0) begin : g_frame
        assign frame_in_window = error_closed;
      end
    end
  endgenerate

  // A first hit's window holds its own frame, because P is less than W, so every earlier error
  // in it is at or after the start and the latest error decides. The open candidate's window can
  // end before its trigger, and a later error would hide an earlier one, or a later UE span would
  // reach back over a window that it does not overlap, so the candidate keeps its own two bits
  // from the first hit on.
  wire error_held = offset_below(frame_error_seq_reg, hit_first_ws, 1'b1, window_w);

  assign prior_error_new[1] = error_in_window[1] || (!frame_error_now && frame_error_valid_reg &&
                                                     error_held);
  assign prior_error_new[0] = window_error_reg || error_in_window[0];
  assign window_error_next = first ? prior_error_new[1] : prior_error_new[0];

  // the span is one-hot, so a flip of it shows as even parity
  assign check_bad = ((^{window_error_reg, window_ue_reg, frame_error_valid_reg, frame_error_seq_reg,
                         ue_valid_reg, ue_until_reg}) != history_parity_reg) | ~(^ue_span_reg);

  wire [SEQ_W-1:0] first_ue_offset = ue_now ? hit_seq + ue_span_reg - hit_first_ws :
      ue_until_reg - hit_first_ws;

  assign prior_ue_new[1] = ue_valid_next && !first_ue_offset[SEQ_W-1];
  assign prior_ue_new[0] = window_ue_reg || (ue_mark && frame_in_window);
  assign window_ue_next = first ? prior_ue_new[1] : prior_ue_new[0];

endmodule
