`ifndef CRS_DEFS_VH
`define CRS_DEFS_VH

// array sizes
`define CRS_CHANNELS 16
`define CRS_SAMPLE_W 14
`define CRS_TIME_W 48
`define CRS_SEQ_W 32
`define CRS_MS_W 32
// front-end settings of one word: HP_SHIFT, MS_SHIFT, MS_MIN and the channel's GAIN
`define CRS_FE_SET_W 52
`define CRS_THR_W 48
`define CRS_COEF_W 16
`define CRS_FEATURES 64
`define CRS_FEATURE_W 16
`define CRS_CLASSES 8
`define CRS_SCORE_W 24
`define CRS_NODES 8192
`define CRS_NODE_W 56
`define CRS_TREES 64
`define CRS_DEPTH 8
`define CRS_DESC_WORDS 32

// window limits in frames
`define CRS_W_MIN 256
`define CRS_W_MAX 2048
`define CRS_P_MIN 128
`define CRS_P_MAX 1024
`define CRS_RING_FRAMES 4096
`define CRS_AGE_LIMIT 4032
`define CRS_DRAIN_MAX 128

// reset values of the front-end settings
`define CRS_FILTER_RESET 32'h00000C0A
`define CRS_MS_MIN_RESET 32'h00000100
`define CRS_GAIN_RESET 32'h04000400

// rice code
`define CRS_RICE_K_INIT 4
`define CRS_RICE_ESC_Q 16
`define CRS_RICE_BLOCK 32

// payload fifo
`define CRS_PAY_FIFO_DEPTH 64
`define CRS_PAY_FIFO_HWM 40

// slot information bus, one SLOT_W field per slot
`define CRS_SLOT_VALID 0
`define CRS_SLOT_CAPTURING 1
`define CRS_SLOT_BANK 2
`define CRS_SLOT_TIME_LSB 3
`define CRS_SLOT_TIME_MSB 50
`define CRS_SLOT_WS_LSB 51
`define CRS_SLOT_WS_MSB 82
`define CRS_SLOT_W_LSB 83
`define CRS_SLOT_W_MSB 94
`define CRS_SLOT_P_LSB 95
`define CRS_SLOT_P_MSB 105
`define CRS_SLOT_GEN_LSB 106
`define CRS_SLOT_GEN_MSB 113
`define CRS_SLOT_HIT_LSB 114
`define CRS_SLOT_HIT_MSB 129
`define CRS_SLOT_FLAGS_LSB 130
`define CRS_SLOT_FLAGS_MSB 137
`define CRS_SLOT_EVENT_LSB 138
`define CRS_SLOT_EVENT_MSB 169
`define CRS_SLOT_LOWCONF_LSB 170
`define CRS_SLOT_LOWCONF_MSB 193
`define CRS_SLOT_BANK_ID_LSB 194
`define CRS_SLOT_BANK_ID_MSB 209
`define CRS_SLOT_CLASSES_LSB 210
`define CRS_SLOT_CLASSES_MSB 213
`define CRS_SLOT_TREES_LSB 214
`define CRS_SLOT_TREES_MSB 220
`define CRS_SLOT_W 221

// slot flags, also descriptor flag bits 8 to 15
`define CRS_SFLAG_RETRIGGER 0
`define CRS_SFLAG_PRETRIG_SHORT 1
`define CRS_SFLAG_TIME_LATE 2
`define CRS_SFLAG_FRAME_ERR 3
`define CRS_SFLAG_FE_UE 4
`define CRS_SFLAG_WATCHDOG 5

// descriptor flags
`define CRS_DFLAG_TRUNCATED 0
`define CRS_DFLAG_PAYLOAD_ERR 1
`define CRS_DFLAG_WINDOW_UE 2
`define CRS_DFLAG_UNCLASSIFIED 3
`define CRS_DFLAG_MALFORMED 4
`define CRS_DFLAG_NO_BANK 5
`define CRS_DFLAG_BANK_UE 6
`define CRS_DFLAG_LOW_CONF 7
`define CRS_DFLAG_RETRIGGER 8
`define CRS_DFLAG_PRETRIG_SHORT 9
`define CRS_DFLAG_TIME_LATE 10
`define CRS_DFLAG_FRAME_ERR 11
`define CRS_DFLAG_FE_UE 12
`define CRS_DFLAG_WATCHDOG 13
`define CRS_DFLAG_ABORTED 14

`define CRS_CLASS_NONE 4'hF
`define CRS_DESC_MAGIC 8'hC5

// bands
`define CRS_BAND_D1 3'd0
`define CRS_BAND_D2 3'd1
`define CRS_BAND_D3 3'd2
`define CRS_BAND_D4 3'd3
`define CRS_BAND_D5 3'd4
`define CRS_BAND_A5 3'd5

// feature vector layout
`define CRS_FV_PEAK 0
`define CRS_FV_ARRIVAL 16
`define CRS_FV_ORDER 32
`define CRS_FV_SPREAD 36
`define CRS_FV_HITS 37
`define CRS_FV_CLIPS 38
`define CRS_FV_RISE 39
`define CRS_FV_DURATION 40
`define CRS_FV_BAND_RATIO 56
`define CRS_FV_LOG_TOTAL 62
`define CRS_FV_PEAK_CHANNEL 63

// error log memory identifiers
`define CRS_MEM_RING0 6'd0
`define CRS_MEM_BANK0 6'd8
`define CRS_MEM_BANK1 6'd12
`define CRS_MEM_FE_FILTER 6'd16
`define CRS_MEM_FE_MS 6'd17
`define CRS_MEM_THRESHOLD 6'd18
`define CRS_MEM_DWT53 6'd19
`define CRS_MEM_DWT97 6'd24
`define CRS_MEM_RICE 6'd30
`define CRS_MEM_PAY_FIFO 6'd31
`define CRS_MEM_DESC_BUF 6'd33
`define CRS_MEM_ROOT0 6'd35
`define CRS_MEM_ROOT1 6'd36
`define CRS_MEM_FEATURE_VEC 6'd37
`define CRS_MEM_FEATURE_STATE 6'd38
`define CRS_MEM_ENERGY 6'd40
`define CRS_MEM_ERRLOG 6'd46

// register groups with check bits
`define CRS_MEM_STG_RING_WRITE 6'd48
`define CRS_MEM_STG_READOUT 6'd49
`define CRS_MEM_STG_DWT53 6'd50
`define CRS_MEM_STG_RICE_FLAGS 6'd51
`define CRS_MEM_STG_RICE_PACK 6'd52
`define CRS_MEM_STG_RECORD 6'd53
`define CRS_MEM_STG_DWT97_FLAGS 6'd54
`define CRS_MEM_STG_ENERGY_FLAGS 6'd55

// band energy pass time-out
`define CRS_MEM_FEATURE_TIMEOUT 6'd56

// readout ended by its guard
`define CRS_MEM_READOUT_GUARD 6'd57

// 9/7 level state check
`define CRS_MEM_DWT97_LEVELS 6'd58

// coder ended by its guard
`define CRS_MEM_RICE_GUARD 6'd59

// control checks and the record writer's progress guard
`define CRS_MEM_CTL_TRIGGER 6'd23
`define CRS_MEM_CTL_CAPTURE 6'd39
`define CRS_MEM_CTL_LIFT 6'd47
`define CRS_MEM_GUARD 6'd60
`define CRS_MEM_CTL_FEATURE 6'd61
`define CRS_MEM_CTL_TREE 6'd62
`define CRS_MEM_CTL_PAYLOAD 6'd63

`endif
