// Directed tests of the forwarding and store-queue design review, included inside module tb.

localparam bit [63:0] RV_BASE = 64'h8c00_0000;  // 1 MiB used by no other test

// AMO WITH A FAILED OWNERSHIP REQUEST
// An AMO to a cold line whose Grant carries an error takes a store/AMO access fault, writes
// nothing and leaves ST_ERROR and m_st_error unchanged. The thread loses no store, so the
// reference model also fails the test at its end if the sticky error rises.
task automatic rv_amo_grant_err();
  bit [63:0] value;
  cfg_keep_retired = 1;
  for (int round = 0; round < 4; round++) begin
    bit [63:0] a = RV_BASE + 64'(round) * 64'h40 + 8 * round;
    lvl_uop amo, load;
    bit sticky = 0;

    l2_grant_error[a[`LVL_PA_W-1:6]] = 1;
    amo = dir_amo(0, `LVL_AMO_ADD, 8, a, 64'h1);
    push(0, amo);
    dir_wait_result(amo, "AMO with a failed Grant");
    l2_grant_error.delete(a[`LVL_PA_W-1:6]);
    dir_require(amo.res_exc && amo.res_cause == `LVL_EXC_ST_ACCESS,
                $sformatf("round %0d: AMO with a failed Grant takes a store/AMO access fault", round));
    repeat (4) begin
      @(posedge clk);
      if (m_st_error[0]) sticky = 1;
    end
    if (sticky) tb_error($sformatf("rv_amo_grant_err round %0d: m_st_error rose for an AMO", round));
    csr_read_reg(8'h40, value);
    if (value[0]) tb_error($sformatf("rv_amo_grant_err round %0d: ST_ERROR reads %h", round, value));

    // memory is unchanged
    load = dir_uop(0, `LVL_OP_LOAD, 8, a);
    push(0, load);
    dir_quiet(0);
    if (value[0]) begin
      csr_write_reg(8'h40, 64'h1);
      repeat (2) @(posedge clk);
    end
  end
endtask

// SELECTOR
task automatic rv_run(string name);
  case (name)
    "rv_amo_grant_err": rv_amo_grant_err();
    default: $fatal(1, "unknown test %s", name);
  endcase
  cfg_keep_retired = 0;
endtask
