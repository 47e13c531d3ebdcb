// =============================================================================
// bw_em_table.sv : one cuckoo table, two choice banks and stash
// =============================================================================

module bw_em_table #(
    parameter  type entry_t    = bw_pkg::bw_em_host_t,
    parameter  int  AW         = 7,
    parameter  int  STASH      = 4,
    parameter  int  BANK_C0    = int'(bw_pkg::BK_EM_H0),
    parameter  int  BANK_C1    = int'(bw_pkg::BK_EM_H1),
    parameter  int  BANK_STASH = int'(bw_pkg::BK_EM_HSTASH),
    parameter  type mop_t      = bw_pkg::bw_mop_t,
    parameter  type rd_ret_t   = bw_pkg::bw_rd_ret_t,
    parameter  int  LAT        = 4,
    localparam int  ENTRY_W    = $bits(entry_t),
    localparam int  ROUTE_W    = $bits(bw_pkg::bw_route_t),
    localparam int  LIVE_W     = 2,
    localparam int  KEY_W      = ENTRY_W - LIVE_W - ROUTE_W,
    localparam int  SOURCES    = 3
) (
    input  logic                                                          clk,
    input  logic                                                          rst_n,
    input  bw_pkg::bw_init_t                                              init_i,
    input  mop_t                                                          mop_i,
    input  bw_pkg::bw_slot_t                                              slot_i,
    input  logic                                                          lk_i,
    input  logic              [            KEY_W-1:0]                     key_i,
    input  logic              [bw_pkg::EM_HASH_W-1:0]                     h0_i,
    input  logic              [bw_pkg::EM_HASH_W-1:0]                     h1_i,
    output logic              [    bw_pkg::BANKS-1:0]                     done_o,
    output rd_ret_t                                                       rd_ret_o,
    output logic              [          SOURCES-1:0]                     err_sbe_o,
    output logic              [          SOURCES-1:0]                     err_dbe_o,
    output logic              [          SOURCES-1:0][bw_pkg::ADDR_W-1:0] err_addr_o,
    output logic                                                          hit_o,
    output bw_pkg::bw_route_t                                             route_o,
    output logic              [          SOURCES-1:0]                     dbe_o
);

  import bw_pkg::*;

  localparam int SRC_C0 = 0;
  localparam int SRC_C1 = 1;
  localparam int SRC_STASH = 2;
  localparam int CANDIDATES = 2 * EM_WAYS + STASH;
  localparam int BANK_LAT = tbl_lat(BANK_C0, 2 ** AW, ENTRY_W, EM_WAYS);
  localparam int MATCH_CYCLES = 3;
  localparam int WAIT_CYCLES = LAT - MATCH_CYCLES;  // access to the read register

  // ===========================================================================
  // Access stage
  // ===========================================================================

  logic                               lk_en;
  logic    [     AW-1:0]              bucket0;
  logic    [     AW-1:0]              bucket1;
  logic    [EM_WAYS-1:0][ENTRY_W-1:0] c0_data;
  logic    [EM_WAYS-1:0][ENTRY_W-1:0] c1_data;
  logic    [  STASH-1:0][ENTRY_W-1:0] stash_data;
  logic    [EM_WAYS-1:0]              c0_sbe;
  logic    [EM_WAYS-1:0]              c0_dbe;
  logic    [EM_WAYS-1:0]              c1_sbe;
  logic    [EM_WAYS-1:0]              c1_dbe;
  logic    [  STASH-1:0]              stash_sbe;
  logic    [  STASH-1:0]              stash_dbe;
  logic    [SOURCES-1:0]              bank_done;
  rd_ret_t [SOURCES-1:0]              bank_ret;
  logic                               unused_sbe;

  assign lk_en = lk_i && !init_i.active;
  assign bucket0 = h0_i[AW-1:0];
  assign bucket1 = h1_i[AW-1:0];

  // corrected silently, reported through the bank error events
  assign unused_sbe = ^{c0_sbe, c1_sbe, stash_sbe, h0_i[EM_HASH_W-1:AW], h1_i[EM_HASH_W-1:AW], slot_i.hdr};

  bw_tbl_bank #(
      .BANK    (BANK_C0),
      .DEPTH   (2 ** AW),
      .DATA_W  (ENTRY_W),
      .COLS    (EM_WAYS),
      .mop_t   (mop_t),
      .rd_ret_t(rd_ret_t)
  ) u_choice0 (
      .clk       (clk),
      .rst_n     (rst_n),
      .init_i    (init_i),
      .mop_i     (mop_i),
      .mnt_go_i  (slot_i.maint && slot_i.mask[BANK_C0]),
      .lk_en_i   (lk_en),
      .lk_addr_i (bucket0),
      .rdata_o   (c0_data),
      .sbe_o     (c0_sbe),
      .dbe_o     (c0_dbe),
      .done_o    (bank_done[SRC_C0]),
      .rd_ret_o  (bank_ret[SRC_C0]),
      .err_sbe_o (err_sbe_o[SRC_C0]),
      .err_dbe_o (err_dbe_o[SRC_C0]),
      .err_addr_o(err_addr_o[SRC_C0])
  );

  bw_tbl_bank #(
      .BANK    (BANK_C1),
      .DEPTH   (2 ** AW),
      .DATA_W  (ENTRY_W),
      .COLS    (EM_WAYS),
      .mop_t   (mop_t),
      .rd_ret_t(rd_ret_t)
  ) u_choice1 (
      .clk       (clk),
      .rst_n     (rst_n),
      .init_i    (init_i),
      .mop_i     (mop_i),
      .mnt_go_i  (slot_i.maint && slot_i.mask[BANK_C1]),
      .lk_en_i   (lk_en),
      .lk_addr_i (bucket1),
      .rdata_o   (c1_data),
      .sbe_o     (c1_sbe),
      .dbe_o     (c1_dbe),
      .done_o    (bank_done[SRC_C1]),
      .rd_ret_o  (bank_ret[SRC_C1]),
      .err_sbe_o (err_sbe_o[SRC_C1]),
      .err_dbe_o (err_dbe_o[SRC_C1]),
      .err_addr_o(err_addr_o[SRC_C1])
  );

  bw_em_stash #(
      .BANK    (BANK_STASH),
      .ENTRIES (STASH),
      .DATA_W  (ENTRY_W),
      .mop_t   (mop_t),
      .rd_ret_t(rd_ret_t)
  ) u_stash (
      .clk       (clk),
      .rst_n     (rst_n),
      .init_i    (init_i),
      .mop_i     (mop_i),
      .mnt_go_i  (slot_i.maint && slot_i.mask[BANK_STASH]),
      .lk_en_i   (lk_en),
      .rdata_o   (stash_data),
      .sbe_o     (stash_sbe),
      .dbe_o     (stash_dbe),
      .done_o    (bank_done[SRC_STASH]),
      .rd_ret_o  (bank_ret[SRC_STASH]),
      .err_sbe_o (err_sbe_o[SRC_STASH]),
      .err_dbe_o (err_dbe_o[SRC_STASH]),
      .err_addr_o(err_addr_o[SRC_STASH])
  );

  always_comb begin
    done_o             = '0;
    done_o[BANK_C0]    = bank_done[SRC_C0];
    done_o[BANK_C1]    = bank_done[SRC_C1];
    done_o[BANK_STASH] = bank_done[SRC_STASH];
  end

  // read return merge, each return gated with its valid bit
  bw_em_ret #(
      .rd_ret_t(rd_ret_t)
  ) u_ret (
      .ret_i(bank_ret),
      .ret_o(rd_ret_o)
  );

  // ===========================================================================
  // Wait for the choice banks
  // ===========================================================================

  // The stash answers in the cycle after the access. It and the lookup's own
  // fields wait here for the choice banks, and for the other table's banks
  // when those are slower.
  typedef struct packed {
    logic [STASH-1:0][ENTRY_W-1:0] data;
    logic [STASH-1:0]              dbe;
  } stash_word_t;

  typedef struct packed {
    logic             version;
    logic [KEY_W-1:0] key;
  } lookup_t;

  logic        [WAIT_CYCLES-1:0]              lk_line;
  stash_word_t                                stash_now;
  stash_word_t                                stash_read;
  lookup_t                                    lookup_now;
  lookup_t                                    lookup_read;
  logic        [    EM_WAYS-1:0][ENTRY_W-1:0] c0_read;
  logic        [    EM_WAYS-1:0][ENTRY_W-1:0] c1_read;
  logic        [    EM_WAYS-1:0]              c0_dbe_read;
  logic        [    EM_WAYS-1:0]              c1_dbe_read;

  assign stash_now.data     = stash_data;
  assign stash_now.dbe      = stash_dbe;
  assign lookup_now.version = slot_i.version;
  assign lookup_now.key     = key_i;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lk_line <= '0;
    end else begin
      lk_line <= WAIT_CYCLES'({lk_line, lk_en});
    end
  end

  bw_delay #(
      .data_t(lookup_t),
      .CYCLES(WAIT_CYCLES)
  ) u_lookup_wait (
      .clk (clk),
      .din (lookup_now),
      .dout(lookup_read)
  );

  bw_delay #(
      .data_t(stash_word_t),
      .CYCLES(WAIT_CYCLES - 1)
  ) u_stash_wait (
      .clk (clk),
      .din (stash_now),
      .dout(stash_read)
  );

  bw_delay #(
      .data_t(logic [2*EM_WAYS-1:0][ENTRY_W-1:0]),
      .CYCLES(WAIT_CYCLES - BANK_LAT)
  ) u_choice_wait (
      .clk (clk),
      .din ({c1_data, c0_data}),
      .dout({c1_read, c0_read})
  );

  bw_delay #(
      .data_t(logic [2*EM_WAYS-1:0]),
      .CYCLES(WAIT_CYCLES - BANK_LAT)
  ) u_choice_dbe_wait (
      .clk (clk),
      .din ({c1_dbe, c0_dbe}),
      .dout({c1_dbe_read, c0_dbe_read})
  );

  // ===========================================================================
  // Read and match stages
  // ===========================================================================

  // The lookup's own fields are registered here for the read stage. The
  // entries of each source are read and compared by a module of their own
  // (bw_em_match), which returns the match registers to the select stage.
  // The key compare is split in two halves there and joined in the select
  // stage to keep the flow key (over 300 bits) out of one cycle.
  logic                       lk_match;
  logic                       version_match;
  logic      [     KEY_W-1:0] key_match;
  logic                       lk_select;
  logic      [CANDIDATES-1:0] eq_lo;
  logic      [CANDIDATES-1:0] eq_hi;
  logic      [CANDIDATES-1:0] usable;
  bw_route_t [CANDIDATES-1:0] route_select;
  logic      [CANDIDATES-1:0] dbe_select;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lk_match  <= 1'b0;
      lk_select <= 1'b0;
    end else begin
      lk_match  <= lk_line[WAIT_CYCLES-1];
      lk_select <= lk_match;
    end
  end

  always_ff @(posedge clk) begin
    version_match <= lookup_read.version;
    key_match     <= lookup_read.key;
  end

  bw_em_match #(
      .entry_t(entry_t),
      .ENTRIES(EM_WAYS)
  ) u_match_c0 (
      .clk      (clk),
      .data_i   (c0_read),
      .dbe_i    (c0_dbe_read),
      .version_i(version_match),
      .key_i    (key_match),
      .eq_lo_o  (eq_lo[0+:EM_WAYS]),
      .eq_hi_o  (eq_hi[0+:EM_WAYS]),
      .usable_o (usable[0+:EM_WAYS]),
      .route_o  (route_select[0+:EM_WAYS]),
      .dbe_o    (dbe_select[0+:EM_WAYS])
  );

  bw_em_match #(
      .entry_t(entry_t),
      .ENTRIES(EM_WAYS)
  ) u_match_c1 (
      .clk      (clk),
      .data_i   (c1_read),
      .dbe_i    (c1_dbe_read),
      .version_i(version_match),
      .key_i    (key_match),
      .eq_lo_o  (eq_lo[EM_WAYS+:EM_WAYS]),
      .eq_hi_o  (eq_hi[EM_WAYS+:EM_WAYS]),
      .usable_o (usable[EM_WAYS+:EM_WAYS]),
      .route_o  (route_select[EM_WAYS+:EM_WAYS]),
      .dbe_o    (dbe_select[EM_WAYS+:EM_WAYS])
  );

  bw_em_match #(
      .entry_t(entry_t),
      .ENTRIES(STASH)
  ) u_match_stash (
      .clk      (clk),
      .data_i   (stash_read.data),
      .dbe_i    (stash_read.dbe),
      .version_i(version_match),
      .key_i    (key_match),
      .eq_lo_o  (eq_lo[2*EM_WAYS+:STASH]),
      .eq_hi_o  (eq_hi[2*EM_WAYS+:STASH]),
      .usable_o (usable[2*EM_WAYS+:STASH]),
      .route_o  (route_select[2*EM_WAYS+:STASH]),
      .dbe_o    (dbe_select[2*EM_WAYS+:STASH])
  );

  // ===========================================================================
  // Select stage
  // ===========================================================================

  logic      [CANDIDATES-1:0] hits;
  logic                       any_hit;
  bw_route_t                  first_route;

  assign hits = eq_lo & eq_hi & usable;

  // first hit in the order choice 0, choice 1, stash
  always_comb begin
    any_hit     = 1'b0;
    first_route = '0;
    for (int c = CANDIDATES - 1; c >= 0; c--) begin
      if (hits[c]) begin
        any_hit     = 1'b1;
        first_route = route_select[c];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hit_o <= 1'b0;
      dbe_o <= '0;
    end else begin
      hit_o            <= lk_select && any_hit;
      dbe_o[SRC_C0]    <= lk_select && (|dbe_select[0+:EM_WAYS]);
      dbe_o[SRC_C1]    <= lk_select && (|dbe_select[EM_WAYS+:EM_WAYS]);
      dbe_o[SRC_STASH] <= lk_select && (|dbe_select[2*EM_WAYS+:STASH]);
    end
  end

  always_ff @(posedge clk) begin
    route_o <= first_route;
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  property p_lookup_not_maint;
    @(posedge clk) disable iff (!rst_n) lk_i |-> !slot_i.maint;
  endproperty
  a_lookup_not_maint :
  assert property (p_lookup_not_maint);

  property p_hit_needs_lookup;
    @(posedge clk) disable iff (!rst_n) hit_o |-> $past(
        lk_en, LAT
    );
  endproperty
  a_hit_needs_lookup :
  assert property (p_hit_needs_lookup);

  property p_one_return;
    @(posedge clk) disable iff (!rst_n) $onehot0(
        {bank_ret[SRC_C0].valid, bank_ret[SRC_C1].valid, bank_ret[SRC_STASH].valid}
    );
  endproperty
  a_one_return :
  assert property (p_one_return);

  initial begin
    assert (tbl_lat(BANK_C1, 2 ** AW, ENTRY_W, EM_WAYS) == BANK_LAT)
    else $fatal(1, "bw_em_table: choice banks of different latency");
    assert (WAIT_CYCLES >= BANK_LAT)
    else $fatal(1, "bw_em_table: LAT %0d below the bank latency %0d", LAT, BANK_LAT);
  end
`endif

endmodule
