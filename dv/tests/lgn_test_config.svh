// Register writes that the block refuses, and how they are logged
class lgn_test_config extends lgn_test_checked;
  typedef logic [APB_ADDR_W-1:0] addr_t;

  int unsigned logged;  // events in the request record since it was cleared
  longint first_info;

  function new(string name, string variant);
    super.new(name, variant);
  endfunction

  virtual task run();
    set_budget(4, 0, 4000);
    env.wait_ready();
    env.regs.clear_all_records();
    case (variant)
      "reg_refused": reg_refused();
      default: fail($sformatf("unknown configuration test %s", variant));
    endcase
  endtask

  task refuse(addr_t addr, data_t data, data_t unchanged, string what);
    data_t value;
    bit slverr;
    env.regs.write(addr, data, slverr);
    if (!slverr) fail($sformatf("%s: write %h completed without PSLVERR", what, data));
    if (logged == 0) first_info = (longint'(data) << 12) | longint'(addr);
    logged++;
    env.regs.read(addr, value, slverr);
    if (slverr || value != unchanged)
      fail($sformatf(
           "%s: reads %h (PSLVERR %0b) after the refused write, expected %h",
           what,
           value,
           slverr,
           unchanged
           ));
    settle();
    env.regs.check_record(0, 0, what, int'(ERR_REG_REFUSED), int'(logged), first_info, logged > 1,
                          0);
  endtask

  task accept(addr_t addr, data_t data, data_t readback, string what);
    data_t value;
    bit slverr;
    env.regs.write(addr, data, slverr);
    if (slverr) fail($sformatf("%s: write %h refused", what, data));
    env.regs.read(addr, value, slverr);
    if (value != readback) fail($sformatf("%s: reads %h, expected %h", what, value, readback));
  endtask

  task reg_refused();
    addr_t waymask = lgn_reg_helper::part_register(3, REG_PART_WAYMASK);
    addr_t quota = lgn_reg_helper::part_register(9, REG_PART_QUOTA);
    data_t value;
    bit slverr;

    env.regs.irq_enable(32'h1);
    refuse(REG_CTRL, 32'h0000_0301, 32'h0000_0C00, "CTRL with interval 3 and miss aging");
    expect_irq_status(32'h1, 32'hF, "interrupt status after a refused write");
    expect_irq_error_line(1'b1, "error interrupt after a refused write");
    refuse(REG_CTRL, 32'h0000_1900, 32'h0000_0C00, "CTRL with interval 25");
    refuse(REG_CTRL, 32'h0000_1F01, 32'h0000_0C00, "CTRL with interval 31");
    refuse(waymask, 32'hFFFF_0000, 32'h0000_FFFF, "WAYMASK with no way");
    refuse(quota, 32'h8000_0005, 32'h7FFF_FFFF, "negative QUOTA");
    refuse(REG_MAINT_CMD, 32'h0000_0020, 32'h0, "MAINT_CMD with op 0");
    refuse(REG_MAINT_CMD, 32'h0000_0013, 32'h0, "MAINT_CMD with op 3");
    refuse(REG_MAINT_CMD, 32'h0000_0031, 32'h0, "MAINT_CMD with scope 3");
    refuse(REG_CNT_SEL, 32'h0003_0102, 32'h0, "CNT_SEL with kind 3");

    // Accepted writes at the limits are not logged
    accept(REG_CTRL, 32'h0000_0401, 32'h0000_0401, "CTRL with interval 4");
    accept(REG_CTRL, 32'h0000_1800, 32'h0000_1800, "CTRL with interval 24");
    accept(waymask, 32'h0000_8000, 32'h0000_8000, "WAYMASK with one way");
    accept(quota, 32'h0000_0000, 32'h0000_0000, "QUOTA 0");
    accept(quota, 32'h7FFF_FFFF, 32'h7FFF_FFFF, "largest QUOTA");
    accept(REG_CNT_SEL, 32'h0002_0F07, 32'h0002_0F07, "CNT_SEL occupancy");
    env.regs.read(12'h30C, value, slverr);
    if (!slverr || value != 0)
      fail($sformatf("unmapped 0x30C: PSLVERR %0b value %h", slverr, value));
    settle();
    env.regs.check_record(0, 0, "request record after accepted writes", int'(ERR_REG_REFUSED),
                          int'(logged), first_info, 1, 0);

    // A clear empties the record, and the next refusal is captured afresh
    env.regs.clear_record(0, 0);
    env.regs.irq_clear(32'h1);
    expect_irq_error_line(1'b0, "error interrupt after the clear");
    logged = 0;
    refuse(REG_PART_BASE + 12'h0F0, 32'h0, 32'h0000_FFFF, "WAYMASK[15] empty");
    env.regs.irq_enable(32'h0);
    expect_irq_error_line(1'b0, "error interrupt with its enable clear");
    expect_irq_status(32'h1, 32'hF, "interrupt status with its enable clear");
    accept(waymask, 32'h0000_FFFF, 32'h0000_FFFF, "WAYMASK restored");
    accept(REG_CTRL, 32'h0000_0C00, 32'h0000_0C00, "CTRL restored");
  endtask
endclass
