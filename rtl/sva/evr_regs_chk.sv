module evr_regs_chk #(
    parameter integer GLOBAL_BITS = 32,
    parameter integer BANK_BITS = 32,
    parameter integer SET_BITS = 32,
    parameter integer DERIVED_BITS = 32
) (
    input wire                    clk,
    input wire                    rst_n,
    input wire                    bus_rst_n,
    input wire                    psel,
    input wire                    penable,
    input wire                    pwrite,
    input wire [            11:0] paddr,
    input wire [            31:0] pwdata,
    input wire [            31:0] prdata,
    input wire                    pready,
    input wire                    pslverr,
    input wire                    adc_upd_i,
    input wire                    regs_commit_o,
    input wire                    pending,
    input wire                    dirty,
    input wire                    cfg_space,
    input wire                    write_ok,
    input wire                    shadow_write,
    input wire [ GLOBAL_BITS-1:0] shadow_global,
    input wire [ GLOBAL_BITS-1:0] active_global,
    input wire [ GLOBAL_BITS-1:0] applied_global,
    input wire [    SET_BITS-1:0] shadow_bank,
    input wire [    SET_BITS-1:0] active_bank,
    input wire [   BANK_BITS-1:0] applied_bank,
    input wire [DERIVED_BITS-1:0] derived_coef
);

  wire landing = adc_upd_i && pending;
  wire setup = psel && !penable;
  wire access = psel && penable;
  wire clean = !dirty && !pending && !shadow_write;
  wire [12:0] request = {pwrite, paddr};
  wire [GLOBAL_BITS+SET_BITS-1:0] shadow_set = {shadow_global, shadow_bank};
  wire [GLOBAL_BITS+SET_BITS-1:0] active_set = {active_global, active_bank};
  wire [GLOBAL_BITS+BANK_BITS-1:0] applied_set = {applied_global, applied_bank};

  // apb3 protocol, zero wait states
  a_pready :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) pready);

  a_enable_in_select :
  assert property (@(posedge clk) disable iff (!bus_rst_n) penable |-> psel);

  a_setup_before_access :
  assert property (@(posedge clk) disable iff (!bus_rst_n) access |-> $past(setup));

  a_access_one_clock :
  assert property (@(posedge clk) disable iff (!bus_rst_n) access |=> !penable);

  a_request_stable :
  assert property (@(posedge clk) disable iff (!bus_rst_n) access |-> $stable(request));

  a_wdata_stable :
  assert property (@(posedge clk) disable iff (!bus_rst_n) access && pwrite |-> $stable(pwdata));

  // error responses
  a_error_no_data :
  assert property (@(posedge clk) pslverr |-> prdata == 32'd0);

  a_bus_reset_idle :
  assert property (@(posedge clk) !bus_rst_n |-> !pslverr && prdata == 32'd0);

  a_core_reset_refused :
  assert property (@(posedge clk) !rst_n && bus_rst_n && access |-> pslverr);

  a_pending_refused :
  assert property (@(posedge clk) disable iff (!rst_n)
      bus_rst_n && access && pwrite && cfg_space && pending |-> pslverr && !write_ok);

  // nothing is written by logic that is in reset
  a_no_write_in_reset :
  assert property (@(posedge clk) !rst_n |-> !write_ok);

  // commit atomicity
  a_applied_at_boundary :
  assert property (@(posedge clk) disable iff (!rst_n) !adc_upd_i |=> $stable(applied_set));

  a_active_at_landing :
  assert property (@(posedge clk) disable iff (!rst_n) !landing |=> $stable(active_set));

  a_derived_at_landing :
  assert property (@(posedge clk) disable iff (!rst_n) !landing |=> $stable(derived_coef));

  a_landing_copies_shadow :
  assert property (@(posedge clk) disable iff (!rst_n) landing |=> active_set == $past(shadow_set));

  a_shadow_held_while_pending :
  assert property (@(posedge clk) disable iff (!rst_n) pending |=> $stable(shadow_set));

  a_commit_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) landing |=> regs_commit_o && !pending);

  a_commit_after_landing :
  assert property (@(posedge clk) disable iff (!rst_n) regs_commit_o |-> $past(landing));

  // a clean shadow set follows the active set
  a_clean_refresh :
  assert property (@(posedge clk) disable iff (!rst_n) clean |=> shadow_set == $past(active_set));

  a_write_marks_dirty :
  assert property (@(posedge clk) disable iff (!rst_n) shadow_write |=> dirty);

endmodule

bind evr_regs evr_regs_chk #(
    .GLOBAL_BITS(GLOBAL_WORDS * EVR_DATA_W),
    .BANK_BITS(BANK_BITS),
    .SET_BITS(EVR_BANK_SETS * BANK_BITS),
    .DERIVED_BITS(DERIVED_WORDS * EVR_DATA_W)
) u_regs_chk (
    .clk(clk),
    .rst_n(rst_n),
    .bus_rst_n(bus_rst_n),
    .psel(psel),
    .penable(penable),
    .pwrite(pwrite),
    .paddr(paddr),
    .pwdata(pwdata),
    .prdata(prdata),
    .pready(pready),
    .pslverr(pslverr),
    .adc_upd_i(adc_upd_i),
    .regs_commit_o(regs_commit_o),
    .pending(pending),
    .dirty(dirty),
    .cfg_space(cfg_space),
    .write_ok(write_ok),
    .shadow_write(shadow_write),
    .shadow_global(shadow_global),
    .active_global(active_global),
    .applied_global(applied_global),
    .shadow_bank(shadow_bank),
    .active_bank(active_bank),
    .applied_bank(applied_bank),
    .derived_coef(derived_coef)
);
