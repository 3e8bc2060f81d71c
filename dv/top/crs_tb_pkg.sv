package crs_tb_pkg;

  // register map
  localparam logic [17:0] REG_ID = 18'h000;
  localparam logic [17:0] REG_INSTANCE = 18'h004;
  localparam logic [17:0] REG_CTRL = 18'h008;
  localparam logic [17:0] REG_COMMIT = 18'h00C;
  localparam logic [17:0] REG_CMD = 18'h010;
  localparam logic [17:0] REG_STATUS = 18'h014;
  localparam logic [17:0] REG_SCRUB_INTERVAL = 18'h018;
  localparam logic [17:0] REG_IRQ_STATUS = 18'h020;
  localparam logic [17:0] REG_IRQ_ENABLE = 18'h024;
  localparam logic [17:0] REG_TIME_LO = 18'h030;
  localparam logic [17:0] REG_TIME_HI = 18'h034;
  localparam logic [17:0] REG_TIME_LOAD_LO = 18'h038;
  localparam logic [17:0] REG_TIME_LOAD_HI = 18'h03C;
  localparam logic [17:0] REG_WINDOW = 18'h040;
  localparam logic [17:0] REG_HOLDOFF = 18'h044;
  localparam logic [17:0] REG_COINC = 18'h048;
  localparam logic [17:0] REG_FILTER = 18'h04C;
  localparam logic [17:0] REG_MS_MIN = 18'h050;
  localparam logic [17:0] REG_WATCHDOG = 18'h054;
  localparam logic [17:0] REG_CLASSIFY = 18'h058;
  localparam logic [17:0] REG_GAIN = 18'h060;
  localparam logic [17:0] REG_THRESH = 18'h080;
  localparam logic [17:0] REG_DESC_BASE = 18'h0A0;
  localparam logic [17:0] REG_DESC_COUNT = 18'h0A4;
  localparam logic [17:0] REG_DESC_PROD = 18'h0A8;
  localparam logic [17:0] REG_DESC_CONS = 18'h0AC;
  localparam logic [17:0] REG_PAY_BASE = 18'h0B0;
  localparam logic [17:0] REG_PAY_PAGES = 18'h0B4;
  localparam logic [17:0] REG_PAY_PROD = 18'h0B8;
  localparam logic [17:0] REG_PAY_CONS = 18'h0BC;
  localparam logic [17:0] REG_ERRLOG_STATUS = 18'h100;
  localparam logic [17:0] REG_ERRLOG_ENTRY = 18'h104;
  localparam logic [17:0] REG_AXI_ERR_ADDR = 18'h110;
  localparam logic [17:0] REG_AXI_ERR_INFO = 18'h114;
  localparam logic [17:0] REG_ACTIVE = 18'h100;

  localparam logic [17:0] CNT_TRIGGERS = 18'h0C0;
  localparam logic [17:0] CNT_RECORDS = 18'h0C4;
  localparam logic [17:0] CNT_DROPS = 18'h0C8;
  localparam logic [17:0] CNT_DROP_SLOT = 18'h0CC;
  localparam logic [17:0] CNT_DROP_DESC = 18'h0D0;
  localparam logic [17:0] CNT_DROP_DESC_ERR = 18'h0D4;
  localparam logic [17:0] CNT_RETRIGGERS = 18'h0D8;
  localparam logic [17:0] CNT_FRAME_ERRORS = 18'h0DC;
  localparam logic [17:0] CNT_WATCHDOG = 18'h0E0;
  localparam logic [17:0] CNT_CE = 18'h0E4;
  localparam logic [17:0] CNT_UE = 18'h0E8;
  localparam logic [17:0] CNT_TMR_FIX = 18'h0EC;
  localparam logic [17:0] CNT_TRUNCATED = 18'h0F0;
  localparam logic [17:0] CNT_PAYLOAD_ERR = 18'h0F4;
  localparam logic [17:0] CNT_CAND_EXPIRED = 18'h0F8;

  function automatic logic [17:0] reg_bank_state(int bank);
    return 18'h1C0 + 18'(16 * bank);
  endfunction

  function automatic logic [17:0] reg_bank_id(int bank);
    return 18'h1C4 + 18'(16 * bank);
  endfunction

  function automatic logic [17:0] reg_bank_size(int bank);
    return 18'h1C8 + 18'(16 * bank);
  endfunction

  function automatic logic [17:0] reg_root(int bank, int tree);
    return 18'h1000 + 18'(256 * bank) + 18'(4 * tree);
  endfunction

  function automatic logic [17:0] reg_node(int bank, int node);
    return 18'h20000 + 18'(32'h10000 * bank) + 18'(8 * node);
  endfunction

  // interrupt causes
  localparam int IRQ_RECORD = 0;
  localparam int IRQ_DROP = 1;
  localparam int IRQ_DESC_ERR = 2;
  localparam int IRQ_PAYLOAD_ERR = 3;
  localparam int IRQ_UE = 4;
  localparam int IRQ_BANK_BAD = 5;
  localparam int IRQ_TIME_LATE = 6;
  localparam int IRQ_WATCHDOG = 7;
  localparam int IRQ_FRAME_ERR = 8;
  localparam int IRQ_COMMIT_DONE = 9;
  localparam int IRQ_COMMIT_REFUSED = 10;
  localparam int IRQ_CE = 11;
  localparam int IRQ_TMR_FIX = 12;
  localparam int IRQ_ERRLOG_OVERFLOW = 13;

  // descriptor flags, word 0 bit 16 + n
  localparam int FLAG_TRUNCATED = 0;
  localparam int FLAG_PAYLOAD_ERR = 1;
  localparam int FLAG_WINDOW_UE = 2;
  localparam int FLAG_UNCLASSIFIED = 3;
  localparam int FLAG_MALFORMED = 4;
  localparam int FLAG_NO_BANK = 5;
  localparam int FLAG_BANK_UE = 6;
  localparam int FLAG_LOW_CONF = 7;
  localparam int FLAG_RETRIGGER = 8;
  localparam int FLAG_PRETRIG_SHORT = 9;
  localparam int FLAG_TIME_LATE = 10;
  localparam int FLAG_FRAME_ERR = 11;
  localparam int FLAG_FE_UE = 12;
  localparam int FLAG_WATCHDOG = 13;
  localparam int FLAG_ABORTED = 14;

  localparam logic [1:0] RESP_OKAY = 2'b00;
  localparam logic [1:0] RESP_SLVERR = 2'b10;
  localparam logic [1:0] RESP_DECERR = 2'b11;

  // shared sparse memory behind the AXI4 port, 64-bit words by address / 8
  logic [63:0] memory_words[longint unsigned];

  function automatic void memory_write(longint unsigned address, logic [63:0] data);
    memory_words[address >> 3] = data;
  endfunction

  function automatic logic [63:0] memory_read(longint unsigned address);
    if (memory_words.exists(address >> 3)) return memory_words[address >> 3];
    return 64'hDEAD_BEEF_DEAD_BEEF;
  endfunction

  // the model's events of checked records, written for the float64 pipeline
  import "DPI-C" function chandle crs_tb_events_open(input string path);
  import "DPI-C" function void crs_tb_events_close(input chandle file);
  import "DPI-C" function int crs_tb_events_write(input chandle file, input chandle handle, input int index);

  // a checked record's fields and the checks it failed
  typedef struct {
    int index;
    int event_number;
    logic [15:0] flags;
    int class_value;
    int generation;
    int window;
    int pretrigger;
    int bank;
    int bank_id;
    int failed;
  } record_note_t;

  // pass and fail bookkeeping
  int unsigned checks = 0;
  int unsigned errors = 0;

  function automatic void check_pass();
    checks++;
  endfunction

  // while soft_checks is set a failed check is only counted and shown, so that a test can judge a record's
  // differences itself; the first message is kept for its report
  bit soft_checks = 0;
  int unsigned soft_errors = 0;
  string soft_first = "";

  // a record's differences from the model, kept for the test that judges them
  typedef struct {
    int index;
    logic [31:0] event_number;
    logic [15:0] flags;
    logic [3:0] class_id;
    int differences;
    string first;
    int word;
    logic [63:0] expected;
    logic [63:0] seen;
    longint unsigned cycle;
  } verdict_t;

  function automatic void check_fail(string message);
    if (soft_checks) begin
      if (soft_errors == 0) soft_first = message;
      soft_errors++;
      $display("difference: %s", message);
      return;
    end
    errors++;
    $error("%s", message);
  endfunction

  function automatic void check(bit condition, string message);
    if (condition) checks++;
    else check_fail(message);
  endfunction

  function automatic void check_equal(longint unsigned seen, longint unsigned expected, string what);
    if (seen == expected) checks++;
    else check_fail($sformatf("%s: expected %0h, seen %0h", what, expected, seen));
  endfunction

  function automatic void report_result(string top);
    if (errors == 0 && checks > 0) $display("RESULT %s PASS checks=%0d", top, checks);
    else $display("RESULT %s FAIL errors=%0d", top, errors == 0 ? 1 : errors);
  endfunction

endpackage
