// ============================================================================
// ahs_tests_reset_x.svh : control outputs out of reset from X
// ============================================================================

// Samples taken and samples with an unknown control output
int reset_x_samples;
int reset_x_unknown;
bit reset_x_watch;

function automatic logic [4:0] control_outputs();
  return {run_cmd_ready, run_active, apb_pready, apb_pslverr, m_axis_tvalid};
endfunction

// Every sort clock once the pins have been asserted
always @(posedge sort_clk) begin
  if (reset_x_watch) begin
    #1;
    reset_x_samples++;
    if ($isunknown(control_outputs())) begin
      if (reset_x_unknown < 8)
        $display("[%0t] reset_x: control outputs %b (ready, active, pready, pslverr, tvalid)",
                 $time, control_outputs());
      reset_x_unknown++;
    end
  end
end

task automatic expect_known(input string when);
  check(!$isunknown(control_outputs()),
        $sformatf("reset_x: control outputs %b %s", control_outputs(), when));
endtask

// ============================================================================
// Both resets from power-up, released in the order of +RESET_ORDER, then
// each domain's reset alone
// ============================================================================
task automatic test_reset_x();
  string order;
  if (!$value$plusargs("RESET_ORDER=%s", order)) order = "link_first";
  check(order == "link_first" || order == "sort_first", {"reset_x: unknown order ", order});

  // The pins fall at 1 ps, before the first clock edge
  #2;
  check(link_rst_n === 1'b0 && sort_rst_n === 1'b0, "reset_x: both reset pins asserted");
  reset_x_watch = 1'b1;
  repeat (4) @(posedge link_clk);
  expect_known("with both resets asserted");

  // Staggered release
  if (order == "sort_first") begin
    @(negedge sort_clk);
    sort_rst_n = 1'b1;
    repeat (8) @(posedge link_clk);
    expect_known("with the link reset still asserted");
    @(negedge link_clk);
    link_rst_n = 1'b1;
  end else begin
    @(negedge link_clk);
    link_rst_n = 1'b1;
    repeat (8) @(posedge link_clk);
    expect_known("with the sort reset still asserted");
    @(negedge sort_clk);
    sort_rst_n = 1'b1;
  end
  repeat (16) @(posedge link_clk);
  expect_known("after both resets end");
  check(run_cmd_ready === 1'b1, "reset_x: run_cmd_ready high after both resets end");

  // Sort reset alone
  @(negedge sort_clk);
  sort_rst_n = 1'b0;
  repeat (8) @(posedge sort_clk);
  expect_known("during the sort reset alone");
  @(negedge sort_clk);
  sort_rst_n = 1'b1;
  repeat (16) @(posedge link_clk);
  expect_known("after the sort reset alone");

  // Link reset alone
  @(negedge link_clk);
  link_rst_n = 1'b0;
  repeat (4) @(posedge link_clk);
  expect_known("during the link reset alone");
  @(negedge link_clk);
  link_rst_n = 1'b1;
  repeat (16) @(posedge link_clk);
  expect_known("after the link reset alone");
  check(run_cmd_ready === 1'b1, "reset_x: run_cmd_ready high after the link reset alone");

  reset_x_watch = 1'b0;
  check(reset_x_samples > 100, $sformatf("reset_x: %0d samples taken", reset_x_samples));
  check(reset_x_unknown == 0,
        $sformatf("reset_x: %0d of %0d sort-clock samples with an unknown control output",
                  reset_x_unknown, reset_x_samples));
endtask
