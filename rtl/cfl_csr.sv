// Register file and counters
module cfl_csr
  import cfl_pkg::*;
#(
    parameter int DIES = 8,
    parameter int PLANES = 4,
    parameter int SUPERBLOCKS = 1024,
    parameter int MAP_PAGE_UNITS = 4,
    parameter bit HOST_MAP_EN = 1'b1,
    parameter bit COLD_STREAM_EN = 1'b1,
    localparam int SB_COUNT_W = $clog2(SUPERBLOCKS + 1),
    localparam int PROG_UNITS_W = $clog2(MAX_PLANES * UNITS_PER_PAGE + 1),
    localparam int STROBE_W = APB_DATA_W / 8,
    localparam int PROT_W = 3
) (
    input logic i_clk,
    input logic i_rst_n,

    // APB4
    input  logic                  i_psel,
    input  logic                  i_penable,
    input  logic                  i_pwrite,
    input  logic [APB_ADDR_W-1:0] i_paddr,
    input  logic [APB_DATA_W-1:0] i_pwdata,
    input  logic [  STROBE_W-1:0] i_pstrb,
    // Protection attributes are accepted and ignored
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic [    PROT_W-1:0] i_pprot,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                  o_pready,
    output logic [APB_DATA_W-1:0] o_prdata,
    output logic                  o_pslverr,

    // Configuration and control
    output cfg_t o_cfg,
    output logic o_clear_map_loss,

    // Sweep
    input  logic i_sweep_done_map,
    input  logic i_sweep_done_alloc,
    input  logic i_sweep_done_fsch,
    input  logic i_sweep_done_gc,
    output logic o_block_ready,

    // Status
    input logic                  i_flash_live,
    input logic                  i_read_only,
    input logic                  i_map_loss,
    input logic [SB_COUNT_W-1:0] i_free_count,
    input logic [SB_COUNT_W-1:0] i_retired_count,
    input logic                  i_gc_active,

    // Host-held map key and epoch
    input  key_state_e               i_key_state,
    input  logic                     i_gen_exhausted,
    input  logic       [EPOCH_W-1:0] i_epoch,
    input  logic       [  GEN_W-1:0] i_generation,
    output logic                     o_rotate_valid,
    input  logic                     i_rotate_ready,
    output logic       [  KEY_W-1:0] o_stage_key,
    output logic       [NONCE_W-1:0] o_stage_nonce,

    // Counter events
    input logic                    i_evt_host_write_unit,
    input logic                    i_evt_host_read_unit,
    input logic                    i_evt_prog_host_unit,
    input logic                    i_evt_prog_gc_unit,
    input logic                    i_evt_prog_map_unit,
    input logic                    i_evt_prog_summary_unit,
    input logic [PROG_UNITS_W-1:0] i_evt_prog_pad_units,
    input logic                    i_evt_erase,
    input logic                    i_evt_fallback_tag,
    input logic                    i_evt_fallback_subregion,
    input logic                    i_evt_fallback_dirty,
    input logic                    i_evt_fallback_oob,
    input logic                    i_evt_fallback_type,
    input logic                    i_evt_fallback_disabled,
    input logic                    i_evt_gc_victim,
    input logic                    i_evt_gc_relocation,
    input logic                    i_evt_gc_cas_fail,
    input logic                    i_evt_program_fail,
    input logic                    i_evt_erase_fail,
    input logic                    i_evt_read_fail,
    input logic                    i_evt_gc_read_fail,
    input logic                    i_evt_retired,
    input logic                    i_evt_unknown_completion,
    input logic                    i_evt_stale_drop,
    input logic                    i_evt_stale_beat,
    input logic                    i_evt_busy_tag,
    input logic                    i_evt_integrity,
    input logic                    i_evt_map_loss_cleared,
    input logic                    i_evt_map_read,
    input logic                    i_evt_map_writeback,
    input logic                    i_evt_invalid
);

  // Address fields
  localparam int REG_PAGE_BYTES = 256;
  localparam int BYTE_W = $clog2(STROBE_W);
  localparam int OFFSET_W = $clog2(REG_PAGE_BYTES);
  localparam int WORD_W = OFFSET_W - BYTE_W;
  localparam int REG_PAGE_W = APB_ADDR_W - OFFSET_W;

  // Register words of page 0
  localparam logic [WORD_W-1:0] WORD_ID = WORD_W'(0);
  localparam logic [WORD_W-1:0] WORD_GEOMETRY = WORD_W'(1);
  localparam logic [WORD_W-1:0] WORD_CTRL = WORD_W'(2);
  localparam logic [WORD_W-1:0] WORD_STATUS = WORD_W'(3);
  localparam logic [WORD_W-1:0] WORD_POOL = WORD_W'(4);
  localparam logic [WORD_W-1:0] WORD_GC_START = WORD_W'(5);
  localparam logic [WORD_W-1:0] WORD_GC_STOP = WORD_W'(6);
  localparam logic [WORD_W-1:0] WORD_GC_RESERVE = WORD_W'(7);
  localparam logic [WORD_W-1:0] WORD_WL_LIMIT = WORD_W'(8);
  localparam logic [WORD_W-1:0] WORD_WL_INTERVAL = WORD_W'(9);
  localparam logic [WORD_W-1:0] WORD_AGING_LIMIT = WORD_W'(10);
  localparam logic [WORD_W-1:0] WORD_HINT_THRESHOLD = WORD_W'(11);
  localparam logic [WORD_W-1:0] WORD_EPOCH = WORD_W'(12);
  localparam logic [WORD_W-1:0] WORD_GENERATION = WORD_W'(13);
  localparam logic [WORD_W-1:0] WORD_GC_LOW = WORD_W'(14);
  localparam logic [WORD_W-1:0] WORD_KEY0 = WORD_W'(16);
  localparam logic [WORD_W-1:0] WORD_KEY7 = WORD_W'(23);
  localparam logic [WORD_W-1:0] WORD_KEY_NONCE = WORD_W'(24);

  localparam logic [REG_PAGE_W-1:0] PAGE_REGISTERS = REG_PAGE_W'(0);
  localparam logic [REG_PAGE_W-1:0] PAGE_COUNTERS = REG_PAGE_W'(1);

  // Register fields
  localparam logic [APB_DATA_W-1:0] ID_VALUE = 'h4346_4C31;
  localparam int GEOMETRY_COUNT_W = 4;
  localparam int GEOMETRY_DIES = 0;
  localparam int GEOMETRY_PLANES = 4;
  localparam int GEOMETRY_HOST_MAP = 8;
  localparam int GEOMETRY_COLD_STREAM = 9;
  localparam int GEOMETRY_MAP_PAGE = 10;
  localparam int GEOMETRY_SUPERBLOCKS = 16;
  localparam int GEOMETRY_SUPERBLOCKS_W = APB_DATA_W - GEOMETRY_SUPERBLOCKS;
  localparam int CTRL_ROTATE = 0;
  localparam int CTRL_CLEAR_MAP_LOSS = 1;
  localparam int STATUS_SWEEP_DONE = 0;
  localparam int STATUS_FLASH_LIVE = 1;
  localparam int STATUS_READ_ONLY = 2;
  localparam int STATUS_GC_ACTIVE = 3;
  localparam int STATUS_MAP_LOSS = 4;
  localparam int STATUS_KEY_STATE = 5;
  localparam int STATUS_GEN_EXHAUSTED = 7;
  localparam int POOL_FREE = 0;
  localparam int POOL_RETIRED = 16;
  localparam int KEY_WORDS = KEY_W / APB_DATA_W;

  // Counters
  localparam int COUNTERS = 29;
  localparam int COUNTER_W = 48;
  localparam int COUNTER_HIGH_W = COUNTER_W - APB_DATA_W;
  localparam int COUNTER_WORDS = 2;
  localparam int COUNTER_INDEX_W = WORD_W - $clog2(COUNTER_WORDS);
  localparam int CNT_HOST_WRITE_UNITS = 0;
  localparam int CNT_HOST_READ_UNITS = 1;
  localparam int CNT_PROG_HOST_UNITS = 2;
  localparam int CNT_PROG_GC_UNITS = 3;
  localparam int CNT_PROG_MAP_UNITS = 4;
  localparam int CNT_PROG_SUMMARY_UNITS = 5;
  localparam int CNT_PROG_PAD_UNITS = 6;
  localparam int CNT_ERASES = 7;
  localparam int CNT_FALLBACK_TAG = 8;
  localparam int CNT_FALLBACK_SUBREGION = 9;
  localparam int CNT_FALLBACK_DIRTY = 10;
  localparam int CNT_FALLBACK_OOB = 11;
  localparam int CNT_FALLBACK_TYPE = 12;
  localparam int CNT_FALLBACK_DISABLED = 13;
  localparam int CNT_GC_VICTIMS = 14;
  localparam int CNT_GC_RELOCATIONS = 15;
  localparam int CNT_GC_CAS_FAILS = 16;
  localparam int CNT_PROGRAM_FAILS = 17;
  localparam int CNT_ERASE_FAILS = 18;
  localparam int CNT_READ_FAILS = 19;
  localparam int CNT_RETIRED = 20;
  localparam int CNT_UNKNOWN_COMPLETIONS = 21;
  localparam int CNT_STALE_DROPS = 22;
  localparam int CNT_BUSY_TAG_DROPS = 23;
  localparam int CNT_INTEGRITY_ERRORS = 24;
  localparam int CNT_MAP_LOSS_CLEARED = 25;
  localparam int CNT_MAP_READS = 26;
  localparam int CNT_MAP_WRITEBACKS = 27;
  localparam int CNT_INVALID_COMMANDS = 28;

  // APB transfer
  logic                                                 sample;
  logic                                                 access_done;
  logic                                                 pready_r;
  logic                                                 pslverr_r;
  logic       [     APB_DATA_W-1:0]                     prdata_r;

  // Address decode
  logic       [     REG_PAGE_W-1:0]                     page;
  logic       [         WORD_W-1:0]                     word;
  logic       [COUNTER_INDEX_W-1:0]                     counter_index;
  logic                                                 counter_exists;
  logic                                                 counter_high;
  logic                                                 aligned;
  logic                                                 readable;
  logic                                                 writable;
  logic                                                 access_error;
  logic       [     APB_DATA_W-1:0]                     read_data;
  logic                                                 write_strobe;

  // Counter capture
  logic                                                 capture_pending_r;
  logic       [COUNTER_INDEX_W-1:0]                     capture_index_r;
  logic       [ COUNTER_HIGH_W-1:0]                     capture_value_r;
  logic       [       COUNTERS-1:0][COUNTER_HIGH_W-1:0] capture_r;

  // Registers
  cfg_t                                                 cfg_r;
  logic                                                 rotate_pending_r;
  logic                                                 clear_map_loss_r;
  logic       [      KEY_WORDS-1:0][    APB_DATA_W-1:0] key_r;
  logic       [        NONCE_W-1:0]                     nonce_r;
  logic                                                 block_ready_r;
  key_state_e                                           key_state;

  // Reset values of the configuration registers
  // Hold one victim's relocations and the map pages they can dirty
  localparam int GC_RESERVE_W = $bits(cfg_r.gc_reserve);
  localparam int WL_INTERVAL_W = $bits(cfg_r.wl_interval);
  localparam int AGING_LIMIT_W = $bits(cfg_r.aging_limit);
  localparam int HINT_THRESHOLD_W = $bits(cfg_r.hint_threshold);
  localparam int GC_RESERVE_LEVEL = 2 + MAP_PAGE_UNITS;
  localparam int GC_LOW_LEVEL = GC_RESERVE_LEVEL + 1 + MAP_PAGE_UNITS;
  localparam logic [GC_RESERVE_W-1:0] GC_RESERVE_RESET = GC_RESERVE_W'(GC_RESERVE_LEVEL);
  localparam logic [SB_W-1:0] GC_LOW_RESET = SB_W'(GC_LOW_LEVEL);
  localparam logic [SB_W-1:0] GC_START_RESET = SB_W'(GC_LOW_LEVEL + 1);
  localparam logic [SB_W-1:0] GC_STOP_RESET = SB_W'(GC_LOW_LEVEL + 3);
  localparam logic [ECOUNT_W-1:0] WL_LIMIT_RESET = ECOUNT_W'(64);
  localparam logic [WL_INTERVAL_W-1:0] WL_INTERVAL_RESET = WL_INTERVAL_W'(8);
  localparam logic [AGING_LIMIT_W-1:0] AGING_LIMIT_RESET = AGING_LIMIT_W'(8);
  localparam logic [HINT_THRESHOLD_W-1:0] HINT_THRESHOLD_RESET = HINT_THRESHOLD_W'(1024);

  // Counter state
  logic [          COUNTERS-1:0][  PROG_UNITS_W-1:0] event_amount;
  logic [          COUNTERS-1:0][  PROG_UNITS_W-1:0] event_amount_r;
  logic [          COUNTERS-1:0][     COUNTER_W-1:0] count_r;
  logic [2**COUNTER_INDEX_W-1:0][     COUNTER_W-1:0] count_view;
  logic [2**COUNTER_INDEX_W-1:0][COUNTER_HIGH_W-1:0] capture_view;

  // Split the address
  assign page = i_paddr[APB_ADDR_W-1:OFFSET_W];
  assign word = i_paddr[OFFSET_W-1:BYTE_W];
  assign counter_index = i_paddr[OFFSET_W-1:OFFSET_W-COUNTER_INDEX_W];
  assign counter_high = i_paddr[BYTE_W];
  assign aligned = i_paddr[BYTE_W-1:0] == '0;

  // Widen the counters to every index the address can hold
  assign counter_exists = int'(counter_index) < COUNTERS;

  always_comb begin
    count_view = '0;
    capture_view = '0;
    count_view[COUNTERS-1:0] = count_r;
    capture_view[COUNTERS-1:0] = capture_r;
  end

  // Show a pending rotate as rotating before the host-held map takes it
  assign key_state = rotate_pending_r ? KEY_ROTATING : i_key_state;

  // Decode the address and select read data
  always_comb begin
    readable  = 1'b0;
    writable  = 1'b0;
    read_data = '0;
    if (aligned && page == PAGE_COUNTERS && counter_exists) begin
      readable = 1'b1;
      if (counter_high) begin
        read_data = APB_DATA_W'(capture_view[counter_index]);
      end else begin
        read_data = count_view[counter_index][APB_DATA_W-1:0];
      end
    end else if (aligned && page == PAGE_REGISTERS) begin
      case (word)
        WORD_ID: begin
          readable  = 1'b1;
          read_data = ID_VALUE;
        end
        WORD_GEOMETRY: begin
          readable = 1'b1;
          read_data[GEOMETRY_DIES+:GEOMETRY_COUNT_W] = GEOMETRY_COUNT_W'(DIES);
          read_data[GEOMETRY_PLANES+:GEOMETRY_COUNT_W] = GEOMETRY_COUNT_W'(PLANES);
          read_data[GEOMETRY_HOST_MAP] = HOST_MAP_EN;
          read_data[GEOMETRY_COLD_STREAM] = COLD_STREAM_EN;
          read_data[GEOMETRY_MAP_PAGE] = (MAP_PAGE_UNITS == UNITS_PER_PAGE);
          read_data[GEOMETRY_SUPERBLOCKS+:GEOMETRY_SUPERBLOCKS_W] =
              GEOMETRY_SUPERBLOCKS_W'(SUPERBLOCKS);
        end
        WORD_CTRL: begin
          writable = 1'b1;
        end
        WORD_STATUS: begin
          readable = 1'b1;
          read_data[STATUS_SWEEP_DONE] = block_ready_r;
          read_data[STATUS_FLASH_LIVE] = i_flash_live;
          read_data[STATUS_READ_ONLY] = i_read_only;
          read_data[STATUS_GC_ACTIVE] = i_gc_active;
          read_data[STATUS_MAP_LOSS] = i_map_loss;
          read_data[STATUS_KEY_STATE+:$bits(key_state_e)] = key_state;
          read_data[STATUS_GEN_EXHAUSTED] = i_gen_exhausted;
        end
        WORD_POOL: begin
          readable = 1'b1;
          read_data[POOL_FREE+:SB_COUNT_W] = i_free_count;
          read_data[POOL_RETIRED+:SB_COUNT_W] = i_retired_count;
        end
        WORD_GC_START: begin
          readable = 1'b1;
          writable = 1'b1;
          read_data[SB_W-1:0] = cfg_r.gc_start;
        end
        WORD_GC_STOP: begin
          readable = 1'b1;
          writable = 1'b1;
          read_data[SB_W-1:0] = cfg_r.gc_stop;
        end
        WORD_GC_RESERVE: begin
          readable = 1'b1;
          writable = 1'b1;
          read_data[GC_RESERVE_W-1:0] = cfg_r.gc_reserve;
        end
        WORD_GC_LOW: begin
          readable = 1'b1;
          writable = 1'b1;
          read_data[SB_W-1:0] = cfg_r.gc_low;
        end
        WORD_WL_LIMIT: begin
          readable = 1'b1;
          writable = 1'b1;
          read_data[ECOUNT_W-1:0] = cfg_r.wl_limit;
        end
        WORD_WL_INTERVAL: begin
          readable = 1'b1;
          writable = 1'b1;
          read_data[WL_INTERVAL_W-1:0] = cfg_r.wl_interval;
        end
        WORD_AGING_LIMIT: begin
          readable = 1'b1;
          writable = 1'b1;
          read_data[AGING_LIMIT_W-1:0] = cfg_r.aging_limit;
        end
        WORD_HINT_THRESHOLD: begin
          readable = 1'b1;
          writable = 1'b1;
          read_data[HINT_THRESHOLD_W-1:0] = cfg_r.hint_threshold;
        end
        WORD_EPOCH: begin
          readable = 1'b1;
          read_data[EPOCH_W-1:0] = i_epoch;
        end
        WORD_GENERATION: begin
          readable = 1'b1;
          read_data[GEN_W-1:0] = i_generation;
        end
        WORD_KEY_NONCE: begin
          writable = 1'b1;
        end
        default: begin
          writable = (word >= WORD_KEY0) && (word <= WORD_KEY7);
        end
      endcase
    end
  end

  // Check access rights and strobes
  assign access_error = i_pwrite ? (!writable || i_pstrb != '1) : !readable;

  // Sample each transfer the cycle before its access phase ends. The
  // registered ready lets the read mux take a whole cycle.
  assign sample = i_psel && !(pready_r && i_penable);
  assign access_done = pready_r && i_psel && i_penable;
  assign write_strobe = access_done && i_pwrite && !pslverr_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pready_r <= 1'b0;
      pslverr_r <= 1'b0;
      prdata_r <= '0;
      capture_pending_r <= 1'b0;
      capture_index_r <= '0;
      capture_value_r <= '0;
    end else begin
      pready_r <= sample;
      pslverr_r <= sample && access_error;
      prdata_r <= (sample && !i_pwrite && !access_error) ? read_data : '0;
      capture_pending_r <= sample && !i_pwrite && !access_error && page == PAGE_COUNTERS &&
          !counter_high;
      capture_index_r <= counter_index;
      capture_value_r <= count_view[counter_index][COUNTER_W-1:APB_DATA_W];
    end
  end

  assign o_pready  = pready_r;
  assign o_pslverr = pslverr_r;
  assign o_prdata  = prdata_r;

  // Keep the upper bits seen by a low-word read for the high-word read
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      capture_r <= '0;
    end else if (access_done && capture_pending_r) begin
      capture_r[capture_index_r] <= capture_value_r;
    end
  end

  // Configuration registers
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cfg_r.gc_start <= GC_START_RESET;
      cfg_r.gc_stop <= GC_STOP_RESET;
      cfg_r.gc_low <= GC_LOW_RESET;
      cfg_r.gc_reserve <= GC_RESERVE_RESET;
      cfg_r.wl_limit <= WL_LIMIT_RESET;
      cfg_r.wl_interval <= WL_INTERVAL_RESET;
      cfg_r.aging_limit <= AGING_LIMIT_RESET;
      cfg_r.hint_threshold <= HINT_THRESHOLD_RESET;
    end else if (write_strobe && page == PAGE_REGISTERS) begin
      case (word)
        WORD_GC_START:       cfg_r.gc_start <= i_pwdata[SB_W-1:0];
        WORD_GC_STOP:        cfg_r.gc_stop <= i_pwdata[SB_W-1:0];
        WORD_GC_RESERVE:     cfg_r.gc_reserve <= i_pwdata[GC_RESERVE_W-1:0];
        WORD_GC_LOW:         cfg_r.gc_low <= i_pwdata[SB_W-1:0];
        WORD_WL_LIMIT:       cfg_r.wl_limit <= i_pwdata[ECOUNT_W-1:0];
        WORD_WL_INTERVAL:    cfg_r.wl_interval <= i_pwdata[WL_INTERVAL_W-1:0];
        WORD_AGING_LIMIT:    cfg_r.aging_limit <= i_pwdata[AGING_LIMIT_W-1:0];
        WORD_HINT_THRESHOLD: cfg_r.hint_threshold <= i_pwdata[HINT_THRESHOLD_W-1:0];
        default:             ;
      endcase
    end
  end

  assign o_cfg = cfg_r;

  // Staging key and nonce
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      key_r   <= '0;
      nonce_r <= '0;
    end else if (write_strobe && page == PAGE_REGISTERS) begin
      if (word >= WORD_KEY0 && word <= WORD_KEY7) begin
        key_r[WORD_KEY7-word] <= i_pwdata;
      end
      if (word == WORD_KEY_NONCE) begin
        nonce_r <= i_pwdata;
      end
    end
  end

  assign o_stage_key   = key_r;
  assign o_stage_nonce = nonce_r;

  // Control pulses. A rotate stays pending until the host-held map takes it,
  // and a second request before then merges with it.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rotate_pending_r <= 1'b0;
      clear_map_loss_r <= 1'b0;
    end else begin
      clear_map_loss_r <= write_strobe && page == PAGE_REGISTERS && word == WORD_CTRL &&
          i_pwdata[CTRL_CLEAR_MAP_LOSS];
      if (HOST_MAP_EN && write_strobe && page == PAGE_REGISTERS && word == WORD_CTRL &&
          i_pwdata[CTRL_ROTATE]) begin
        rotate_pending_r <= 1'b1;
      end else if (i_rotate_ready) begin
        rotate_pending_r <= 1'b0;
      end
    end
  end

  assign o_rotate_valid   = rotate_pending_r;
  assign o_clear_map_loss = clear_map_loss_r;

  // Block ready once every unit has swept its RAMs
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      block_ready_r <= 1'b0;
    end else begin
      block_ready_r <= i_sweep_done_map && i_sweep_done_alloc && i_sweep_done_fsch &&
          i_sweep_done_gc;
    end
  end

  assign o_block_ready = block_ready_r;

  // Gather the counter events
  always_comb begin
    event_amount = '0;
    event_amount[CNT_HOST_WRITE_UNITS] = PROG_UNITS_W'(i_evt_host_write_unit);
    event_amount[CNT_HOST_READ_UNITS] = PROG_UNITS_W'(i_evt_host_read_unit);
    event_amount[CNT_PROG_HOST_UNITS] = PROG_UNITS_W'(i_evt_prog_host_unit);
    event_amount[CNT_PROG_GC_UNITS] = PROG_UNITS_W'(i_evt_prog_gc_unit);
    event_amount[CNT_PROG_MAP_UNITS] = PROG_UNITS_W'(i_evt_prog_map_unit);
    event_amount[CNT_PROG_SUMMARY_UNITS] = PROG_UNITS_W'(i_evt_prog_summary_unit);
    event_amount[CNT_PROG_PAD_UNITS] = i_evt_prog_pad_units;
    event_amount[CNT_ERASES] = PROG_UNITS_W'(i_evt_erase);
    event_amount[CNT_FALLBACK_TAG] = PROG_UNITS_W'(i_evt_fallback_tag);
    event_amount[CNT_FALLBACK_SUBREGION] = PROG_UNITS_W'(i_evt_fallback_subregion);
    event_amount[CNT_FALLBACK_DIRTY] = PROG_UNITS_W'(i_evt_fallback_dirty);
    event_amount[CNT_FALLBACK_OOB] = PROG_UNITS_W'(i_evt_fallback_oob);
    event_amount[CNT_FALLBACK_TYPE] = PROG_UNITS_W'(i_evt_fallback_type);
    event_amount[CNT_FALLBACK_DISABLED] = PROG_UNITS_W'(i_evt_fallback_disabled);
    event_amount[CNT_GC_VICTIMS] = PROG_UNITS_W'(i_evt_gc_victim);
    event_amount[CNT_GC_RELOCATIONS] = PROG_UNITS_W'(i_evt_gc_relocation);
    event_amount[CNT_GC_CAS_FAILS] = PROG_UNITS_W'(i_evt_gc_cas_fail);
    event_amount[CNT_PROGRAM_FAILS] = PROG_UNITS_W'(i_evt_program_fail);
    event_amount[CNT_ERASE_FAILS] = PROG_UNITS_W'(i_evt_erase_fail);
    event_amount[CNT_READ_FAILS] = PROG_UNITS_W'(i_evt_read_fail) + PROG_UNITS_W'(i_evt_gc_read_fail);
    event_amount[CNT_RETIRED] = PROG_UNITS_W'(i_evt_retired);
    event_amount[CNT_UNKNOWN_COMPLETIONS] = PROG_UNITS_W'(i_evt_unknown_completion);
    event_amount[CNT_STALE_DROPS] = PROG_UNITS_W'(i_evt_stale_drop) + PROG_UNITS_W'(i_evt_stale_beat);
    event_amount[CNT_BUSY_TAG_DROPS] = PROG_UNITS_W'(i_evt_busy_tag);
    event_amount[CNT_INTEGRITY_ERRORS] = PROG_UNITS_W'(i_evt_integrity);
    event_amount[CNT_MAP_LOSS_CLEARED] = PROG_UNITS_W'(i_evt_map_loss_cleared);
    event_amount[CNT_MAP_READS] = PROG_UNITS_W'(i_evt_map_read);
    event_amount[CNT_MAP_WRITEBACKS] = PROG_UNITS_W'(i_evt_map_writeback);
    event_amount[CNT_INVALID_COMMANDS] = PROG_UNITS_W'(i_evt_invalid);
  end

  // Count one cycle after the event, so the adders see only flops
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      event_amount_r <= '0;
      count_r <= '0;
    end else begin
      event_amount_r <= event_amount;
      for (int n = 0; n < COUNTERS; n++) begin
        count_r[n] <= count_r[n] + COUNTER_W'(event_amount_r[n]);
      end
    end
  end

`ifndef SYNTHESIS
  // APB master protocol
  a_setup_then_access :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || $sampled(
      !i_rst_n
  )) i_psel && !i_penable |=> i_psel && i_penable)
  else $error("cfl_csr: setup phase not followed by an access phase");

  a_access_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || $sampled(
      !i_rst_n
  )) i_psel && i_penable && !o_pready |=> $stable(
      {i_paddr, i_pwrite, i_pwdata, i_pstrb}
  ))
  else $error("cfl_csr: transfer changed before it completed");

  a_enable_with_select :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || $sampled(
      !i_rst_n
  )) i_penable |-> i_psel)
  else $error("cfl_csr: penable without psel");

  // Ready and error only in the access phase
  a_ready_in_access :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || $sampled(
      !i_rst_n
  )) o_pready |-> i_psel && i_penable)
  else $error("cfl_csr: pready outside an access phase");

  a_error_with_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || $sampled(
      !i_rst_n
  )) o_pslverr |-> o_pready)
  else $error("cfl_csr: pslverr without pready");

  // Every access completes in two cycles
  a_two_cycle_access :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || $sampled(
      !i_rst_n
  )) i_psel && !i_penable |=> o_pready)
  else $error("cfl_csr: access phase with a wait state");

  // Sweep done is sticky between resets
  a_block_ready_sticky :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || $sampled(
      !i_rst_n
  )) o_block_ready |=> o_block_ready)
  else $error("cfl_csr: block ready fell");

  // Counters never move backwards. Skip the comparison when the edge before was
  // in reset, because after a one-cycle pulse the previous sample still holds
  // the count from before the clear.
  for (genvar n = 0; n < COUNTERS; n++) begin : g_counter_checks
    a_counter_monotonic :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || $sampled(
        !i_rst_n
    )) $past(
        i_rst_n
    ) |-> count_r[n] >= $past(
        count_r[n]
    ))
    else $error("cfl_csr: counter %0d wrapped", n);
  end

  // Known outputs out of reset
  a_outputs_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || $sampled(
      !i_rst_n
  )) !$isunknown(
      {o_pready, o_pslverr, o_block_ready, o_rotate_valid, o_clear_map_loss, o_cfg}
  ))
  else $error("cfl_csr: unknown output");
`endif

endmodule
