// Map request intake
module cfl_map_intake
  import cfl_pkg::*;
  import cfl_map_pkg::*;
#(
    parameter int SEG_ENTRIES = 4096
) (
    input  logic                     i_clk,
    input  logic                     i_rst_n,
    input  logic                     i_enable,
    input  logic                     i_ureq_valid,
    output logic                     o_ureq_ready,
    input  mreq_t                    i_ureq,
    input  logic                     i_acas_valid,
    output logic                     o_acas_ready,
    input  cas_req_t                 i_acas,
    input  logic                     i_gcas_valid,
    output logic                     o_gcas_ready,
    input  cas_req_t                 i_gcas,
    input  logic                     i_gchk_valid,
    output logic                     o_gchk_ready,
    input  logic     [    LBA_W-1:0] i_gchk_lba,
    input  ppa_t                     i_gchk_ppa,
    input  logic     [GC_PEND_W-1:0] i_gchk_id,
    input  logic                     i_xrd_valid,
    output logic                     o_xrd_ready,
    input  logic     [    LBA_W-1:0] i_xrd_lba,
    input  logic                     i_gforce_valid,
    output logic                     o_gforce_ready,
    input  logic     [    SEG_W-1:0] i_gforce_segment,
    input  logic                     i_force_done,
    input  logic     [      WBT_W:0] i_copy_count,
    output logic                     o_force_busy,
    output logic                     o_a_valid,
    output mapreq_t                  o_a_req,
    input  logic                     i_a_take
);

  localparam int SEG_IDX_W = $clog2(SEG_ENTRIES);
  localparam int SOURCES = 6;
  localparam int SRC_UREQ = 0;
  localparam int SRC_ACAS = 1;
  localparam int SRC_GCAS = 2;
  localparam int SRC_GCHK = 3;
  localparam int SRC_XRD = 4;
  localparam int SRC_GFORCE = 5;

  logic    [SOURCES-1:0] request;
  logic    [SOURCES-1:0] grant;
  logic    [SOURCES-1:0] last_r;
  logic                  load;
  logic                  a_valid_r;
  mapreq_t               a_req_r;
  mapreq_t               source_req    [SOURCES];
  mapreq_t               granted_req;
  logic    [    WBT_W:0] force_count_r;
  logic                  force_request;

  // Forces not yet settled by stage A or their MSHR each count as a copy, so
  // that the copies in flight never pass their limit
  assign force_request = i_gforce_valid &&
      ((force_count_r + i_copy_count) < (WBT_W + 1)'(FORCED_COPIES));
  assign o_force_busy = force_count_r != '0;

  assign request = {
    force_request, i_xrd_valid, i_gchk_valid, i_gcas_valid, i_acas_valid, i_ureq_valid
  };

  // Translate each source into a pipeline request
  always_comb begin
    for (int source = 0; source < SOURCES; source++) begin
      source_req[source] = '0;
    end

    case (i_ureq.op)
      MREQ_WRITE: source_req[SRC_UREQ].op = MOP_WRITE;
      MREQ_UNMAP: source_req[SRC_UREQ].op = MOP_UNMAP;
      default:    source_req[SRC_UREQ].op = MOP_LOOKUP;
    endcase
    source_req[SRC_UREQ].lba = i_ureq.lba;
    source_req[SRC_UREQ].id  = ID_W'(i_ureq.uid);
    if (i_ureq.op == MREQ_WRITE) begin
      source_req[SRC_UREQ].new_entry.kind  = L2P_BUFFERED;
      source_req[SRC_UREQ].new_entry.value = PPA_W'(i_ureq.wbi);
    end

    source_req[SRC_ACAS].op = MOP_ACAS;
    source_req[SRC_ACAS].lba = i_acas.lba;
    source_req[SRC_ACAS].id = i_acas.id;
    source_req[SRC_ACAS].expect_entry = i_acas.expect_entry;
    source_req[SRC_ACAS].new_entry = i_acas.new_entry;

    source_req[SRC_GCAS].op = MOP_GCAS;
    source_req[SRC_GCAS].lba = i_gcas.lba;
    source_req[SRC_GCAS].id = i_gcas.id;
    source_req[SRC_GCAS].expect_entry = i_gcas.expect_entry;
    source_req[SRC_GCAS].new_entry = i_gcas.new_entry;

    source_req[SRC_GCHK].op = MOP_GCHK;
    source_req[SRC_GCHK].lba = i_gchk_lba;
    source_req[SRC_GCHK].id = i_gchk_id;
    source_req[SRC_GCHK].expect_entry.kind = L2P_MAPPED;
    source_req[SRC_GCHK].expect_entry.value = i_gchk_ppa;

    source_req[SRC_XRD].op = MOP_XRD;
    source_req[SRC_XRD].lba = i_xrd_lba;

    source_req[SRC_GFORCE].op = MOP_FORCE;
    source_req[SRC_GFORCE].lba = LBA_W'(i_gforce_segment) << SEG_IDX_W;
  end

  // Round robin, starting after the last grant
  always_comb begin
    logic [2*SOURCES-1:0] doubled;
    logic [2*SOURCES-1:0] after_last;
    logic [2*SOURCES-1:0] candidates;
    doubled = {request, request};
    after_last = ~(((2 * SOURCES)'(last_r) << 1) - (2 * SOURCES)'(1));
    candidates = doubled & after_last;
    candidates = candidates & ~(candidates - (2 * SOURCES)'(1));
    grant = candidates[SOURCES-1:0] | candidates[2*SOURCES-1:SOURCES];
  end

  // Select the granted payload
  always_comb begin
    granted_req = '0;
    for (int source = 0; source < SOURCES; source++) begin
      if (grant[source]) begin
        granted_req = granted_req | source_req[source];
      end
    end
  end

  // Load stage A when it is empty or leaving
  assign load = i_enable && (|request) && (!a_valid_r || i_a_take);

  assign o_ureq_ready = load && grant[SRC_UREQ];
  assign o_acas_ready = load && grant[SRC_ACAS];
  assign o_gcas_ready = load && grant[SRC_GCAS];
  assign o_gchk_ready = load && grant[SRC_GCHK];
  assign o_xrd_ready = load && grant[SRC_XRD];
  assign o_gforce_ready = load && grant[SRC_GFORCE];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      a_valid_r <= 1'b0;
      last_r    <= SOURCES'(1) << (SOURCES - 1);
    end else begin
      if (load) begin
        a_valid_r <= 1'b1;
        last_r    <= grant;
      end else if (i_a_take) begin
        a_valid_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (load) begin
      a_req_r <= granted_req;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      force_count_r <= '0;
    end else begin
      force_count_r <= force_count_r + (WBT_W + 1)'(o_gforce_ready) - (WBT_W + 1)'(i_force_done);
    end
  end

  assign o_a_valid = a_valid_r;
  assign o_a_req   = a_req_r;

`ifndef SYNTHESIS
  // Take only what is held
  a_take_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || $sampled(
      !i_rst_n
  )) i_a_take |-> a_valid_r)
  else $error("cfl_map_intake: stage A taken while empty");

  // Unit requests use the three defined operations
  a_ureq_op :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || $sampled(
      !i_rst_n
  )) i_ureq_valid |-> i_ureq.op inside {MREQ_LOOKUP, MREQ_WRITE, MREQ_UNMAP})
  else $error("cfl_map_intake: unit request with opcode %0d", i_ureq.op);

  // One grant at most
  a_grant_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || $sampled(!i_rst_n)) $onehot0(grant))
  else $error("cfl_map_intake: several grants");

  // Nothing accepted before the sweep ends
  a_ready_enable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || $sampled(
      !i_rst_n
  )) !i_enable |-> !(o_ureq_ready || o_acas_ready || o_gcas_ready || o_gchk_ready || o_xrd_ready ||
                     o_gforce_ready))
  else $error("cfl_map_intake: ready during the sweep");

  // A forced writeback is settled once, after it was taken
  a_force_done_taken :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || $sampled(
      !i_rst_n
  )) i_force_done |-> force_count_r != '0)
  else $error("cfl_map_intake: forced writeback settled with none taken");
`endif

endmodule
