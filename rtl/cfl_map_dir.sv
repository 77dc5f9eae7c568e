// Map segment directory
module cfl_map_dir
  import cfl_pkg::*;
  import cfl_map_pkg::*;
#(
    parameter int SEGMENTS = 32768
) (
    input  logic                                    i_clk,
    input  logic                                    i_rst_n,
    output logic                                    o_sweep_done,
    input  logic                                    i_mreq_valid,
    input  logic       [     MSHR_W-1:0]            i_mreq_mshr,
    input  logic       [      SEG_W-1:0]            i_mreq_seg,
    output logic                                    o_mreq_grant,
    output logic                                    o_mrsp_valid,
    output logic       [     MSHR_W-1:0]            o_mrsp_mshr,
    output dir_entry_t                              o_mrsp_entry,
    input  logic                                    i_gmchk_valid,
    output logic                                    o_gmchk_ready,
    input  logic       [      SEG_W-1:0]            i_gmchk_segment,
    input  ppa_t                                    i_gmchk_ppa,
    output logic                                    o_gmchk_rsp_valid,
    output logic                                    o_gmchk_rsp_live,
    input  logic       [WBT_ENTRIES-1:0]            i_done_pending,
    input  logic       [WBT_ENTRIES-1:0][SEG_W-1:0] i_done_seg,
    input  ppa_t       [WBT_ENTRIES-1:0]            i_done_ppa,
    output logic                                    o_release_valid,
    output logic       [      WBT_W-1:0]            o_release_index,
    output logic                                    o_dv_valid,
    output vdelta_t                                 o_dv,
    input  logic                                    i_dv_accept
);

  localparam int ADDR_W = $clog2(SEGMENTS);
  localparam int READERS = 3;
  localparam int READ_UPDATE = 0;
  localparam int READ_MSHR = 1;
  localparam int READ_GMCHK = 2;

  localparam int UPDATE_STATES = 3;
  localparam int UPDATE_W = $clog2(UPDATE_STATES);

  typedef enum logic [UPDATE_W-1:0] {
    UPDATE_IDLE,
    UPDATE_WRITE,
    UPDATE_DELTA
  } update_state_e;

  // Sweep
  logic                            sweep_done_r;
  logic          [     ADDR_W-1:0] sweep_addr_r;

  // Completion update
  update_state_e                   update_state_r;
  logic          [      WBT_W-1:0] update_entry_r;
  logic          [WBT_ENTRIES-1:0] pending_vector;
  logic          [      WBT_W-1:0] pending_index;
  vdelta_t                         delta_r;

  // Port
  logic          [    READERS-1:0] read_request;
  logic          [    READERS-1:0] read_grant;
  logic          [    READERS-1:0] last_r;
  logic          [    READERS-1:0] read_kind_r;
  logic          [     MSHR_W-1:0] read_mshr_r;
  ppa_t                            gmchk_ppa_r;
  logic                            ram_en;
  logic                            ram_we;
  logic          [     ADDR_W-1:0] ram_addr;
  dir_entry_t                      ram_wdata;
  dir_entry_t                      ram_rdata;
  dir_entry_t                      new_entry;

  cfl_ram_sp #(
      .DEPTH(SEGMENTS),
      .WIDTH(DIR_W)
  ) u_directory (
      .i_clk  (i_clk),
      .i_en   (ram_en),
      .i_we   (ram_we),
      .i_addr (ram_addr),
      .i_wdata(ram_wdata),
      .o_rdata(ram_rdata)
  );

  assign o_sweep_done   = sweep_done_r;

  // Pick the lowest completed writeback
  assign pending_vector = i_done_pending & ~(i_done_pending - WBT_ENTRIES'(1));
  always_comb begin
    pending_index = '0;
    for (int entry = 0; entry < WBT_ENTRIES; entry++) begin
      if (pending_vector[entry]) begin
        pending_index = pending_index | WBT_W'(entry);
      end
    end
  end

  // Reads take turns, and the update's write goes first
  assign read_request[READ_UPDATE] = (update_state_r == UPDATE_IDLE) && (|i_done_pending);
  assign read_request[READ_MSHR]   = i_mreq_valid;
  assign read_request[READ_GMCHK]  = i_gmchk_valid;

  always_comb begin
    logic [2*READERS-1:0] doubled;
    logic [2*READERS-1:0] candidates;
    doubled = {read_request, read_request};
    candidates = doubled & ~(((2 * READERS)'(last_r) << 1) - (2 * READERS)'(1));
    candidates = candidates & ~(candidates - (2 * READERS)'(1));
    read_grant = '0;
    if (sweep_done_r && (update_state_r != UPDATE_WRITE)) begin
      read_grant = candidates[READERS-1:0] | candidates[2*READERS-1:READERS];
    end
  end

  assign o_mreq_grant = read_grant[READ_MSHR];
  assign o_gmchk_ready = read_grant[READ_GMCHK];

  // Drive the port
  assign new_entry.written = 1'b1;
  assign new_entry.ppa = i_done_ppa[update_entry_r];

  always_comb begin
    ram_en    = 1'b0;
    ram_we    = 1'b0;
    ram_addr  = '0;
    ram_wdata = '0;
    if (!i_rst_n) begin
      // Leave the RAM idle in reset, where every register may still hold
      // its start value and an address can be past the directory
    end else if (!sweep_done_r) begin
      ram_en   = 1'b1;
      ram_we   = 1'b1;
      ram_addr = sweep_addr_r;
    end else if (update_state_r == UPDATE_WRITE) begin
      ram_en    = 1'b1;
      ram_we    = 1'b1;
      ram_addr  = i_done_seg[update_entry_r][ADDR_W-1:0];
      ram_wdata = new_entry;
    end else if (read_grant[READ_UPDATE]) begin
      ram_en   = 1'b1;
      ram_addr = i_done_seg[pending_index][ADDR_W-1:0];
    end else if (read_grant[READ_MSHR]) begin
      ram_en   = 1'b1;
      ram_addr = i_mreq_seg[ADDR_W-1:0];
    end else if (read_grant[READ_GMCHK]) begin
      ram_en   = 1'b1;
      ram_addr = i_gmchk_segment[ADDR_W-1:0];
    end
  end

  // Sweep the directory to never-written
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sweep_done_r <= 1'b0;
      sweep_addr_r <= '0;
    end else if (!sweep_done_r) begin
      sweep_addr_r <= sweep_addr_r + ADDR_W'(1);
      if (sweep_addr_r == ADDR_W'(SEGMENTS - 1)) begin
        sweep_done_r <= 1'b1;
      end
    end
  end

  // Track what the last read was for
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      last_r      <= READERS'(1) << (READERS - 1);
      read_kind_r <= '0;
      read_mshr_r <= '0;
      gmchk_ppa_r <= '0;
    end else begin
      if (|read_grant) begin
        last_r <= read_grant;
      end
      read_kind_r <= read_grant;
      if (read_grant[READ_MSHR]) begin
        read_mshr_r <= i_mreq_mshr;
      end
      if (read_grant[READ_GMCHK]) begin
        gmchk_ppa_r <= i_gmchk_ppa;
      end
    end
  end

  assign o_mrsp_valid = read_kind_r[READ_MSHR];
  assign o_mrsp_mshr = read_mshr_r;
  assign o_mrsp_entry = ram_rdata;
  assign o_gmchk_rsp_valid = read_kind_r[READ_GMCHK];
  assign o_gmchk_rsp_live = ram_rdata.written && (ram_rdata.ppa == gmchk_ppa_r);

  // Point the directory at the new map page and move one map page count
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      update_state_r <= UPDATE_IDLE;
      update_entry_r <= '0;
      delta_r        <= '0;
    end else begin
      case (update_state_r)
        UPDATE_IDLE: begin
          if (read_grant[READ_UPDATE]) begin
            update_state_r <= UPDATE_WRITE;
            update_entry_r <= pending_index;
          end
        end
        UPDATE_WRITE: begin
          update_state_r    <= UPDATE_DELTA;
          delta_r.map_page  <= 1'b1;
          delta_r.dec_valid <= ram_rdata.written;
          delta_r.dec_sb    <= ram_rdata.ppa.sb;
          delta_r.inc_valid <= 1'b1;
          delta_r.inc_sb    <= new_entry.ppa.sb;
          delta_r.amount    <= AMOUNT_W'(1);
        end
        default: begin
          if (i_dv_accept) begin
            update_state_r <= UPDATE_IDLE;
          end
        end
      endcase
    end
  end

  assign o_dv_valid = update_state_r == UPDATE_DELTA;
  assign o_dv = delta_r;
  assign o_release_valid = (update_state_r == UPDATE_DELTA) && i_dv_accept;
  assign o_release_index = update_entry_r;

`ifndef SYNTHESIS
  // Segments stay inside the directory
  a_mreq_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || $sampled(
      !i_rst_n
  )) o_mreq_grant |-> int'(i_mreq_seg) < SEGMENTS)
  else $error("cfl_map_dir: segment %0d past the directory", i_mreq_seg);

  a_gmchk_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || $sampled(
      !i_rst_n
  )) o_gmchk_ready |-> int'(i_gmchk_segment) < SEGMENTS)
  else $error("cfl_map_dir: GC check of segment %0d past the directory", i_gmchk_segment);

  // The updated entry stays completed until it is released
  a_update_pending :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || $sampled(
      !i_rst_n
  )) update_state_r != UPDATE_IDLE |-> i_done_pending[update_entry_r])
  else $error("cfl_map_dir: update of entry %0d that is not complete", update_entry_r);

  // Nothing is granted during the sweep
  a_sweep_quiet :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || $sampled(
      !i_rst_n
  )) !sweep_done_r |-> read_grant == '0)
  else $error("cfl_map_dir: read granted during the sweep");

  // The valid-count change holds until taken
  a_dv_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || $sampled(
      !i_rst_n
  )) o_dv_valid && !i_dv_accept |=> o_dv_valid && $stable(
      o_dv
  ))
  else $error("cfl_map_dir: valid-count change dropped");
`endif

endmodule
