module evr_regs_chk (
    input wire        clk,
    input wire        rst_n,
    input wire        bus_rst_n,
    input wire        psel,
    input wire        penable,
    input wire        pwrite,
    input wire [11:0] paddr,
    input wire [31:0] pwdata,
    input wire [31:0] prdata,
    input wire        pready,
    input wire        pslverr,
    input wire        adc_upd_i,
    input wire        tre_active_i,
    input wire        regs_commit_o,
    input wire        commit_land,
    input wire        commit_refuse,
    input wire        refused_q,
    input wire        pending,
    input wire        dirty,
    input wire        cfg_space,
    input wire        write_ok,
    input wire        read_ok,
    input wire        shadow_write,
    input wire        regs_tlm_rd_o,
    input wire [31:0] tlm_rdata_i,
    input wire        regs_scrub_repair_o,
    input wire        regs_cfg_fault_o
);

  wire landing = commit_land;
  wire setup = psel && !penable;
  wire access = psel && penable;
  wire [12:0] request = {pwrite, paddr};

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

  // commit control
  a_landing_when_pending :
  assert property (@(posedge clk) disable iff (!rst_n) landing |-> pending && adc_upd_i);

  a_no_landing_in_override :
  assert property (@(posedge clk) disable iff (!rst_n) landing |-> !tre_active_i);

  a_override_holds_commit :
  assert property (@(posedge clk) disable iff (!rst_n) pending && tre_active_i |=> pending);

  a_commit_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) landing |=> regs_commit_o && !pending);

  a_commit_after_landing :
  assert property (@(posedge clk) disable iff (!rst_n) regs_commit_o |-> $past(landing));

  a_refusal_clears_pending :
  assert property (@(posedge clk) disable iff (!rst_n)
      commit_refuse |=> !pending && !dirty && !regs_commit_o && refused_q);

  a_refusal_not_landing :
  assert property (@(posedge clk) disable iff (!rst_n) !(commit_refuse && commit_land));

  a_write_marks_dirty :
  assert property (@(posedge clk) disable iff (!rst_n) shadow_write |=> dirty);

  // telemetry reads and scrub pulses
  a_tlm_read_data :
  assert property (@(posedge clk) disable iff (!rst_n) regs_tlm_rd_o |-> read_ok && prdata == tlm_rdata_i);

  a_scrub_pulse_not_at_landing :
  assert property (@(posedge clk) disable iff (!rst_n)
      landing |-> !regs_scrub_repair_o && !regs_cfg_fault_o);

  a_repair_or_fault :
  assert property (@(posedge clk) disable iff (!rst_n) !(regs_scrub_repair_o && regs_cfg_fault_o));

endmodule

bind evr_regs evr_regs_chk u_regs_chk (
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
    .tre_active_i(tre_active_i),
    .regs_commit_o(regs_commit_o),
    .commit_land(commit_land),
    .commit_refuse(commit_refuse),
    .refused_q(refused_q),
    .pending(pending),
    .dirty(dirty),
    .cfg_space(cfg_space),
    .write_ok(write_ok),
    .read_ok(read_ok),
    .shadow_write(shadow_write),
    .regs_tlm_rd_o(regs_tlm_rd_o),
    .tlm_rdata_i(tlm_rdata_i),
    .regs_scrub_repair_o(regs_scrub_repair_o),
    .regs_cfg_fault_o(regs_cfg_fault_o)
);
