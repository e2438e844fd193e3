module tb_regs_header;

  import alr_pkg::*;
  import alr_regs_pkg::*;

  typedef longint unsigned value_table_t[string];

  int unsigned errors = 0;

  // limits stated in the text of doc/interface.rst, outside its tables
  value_table_t limits = '{
      "ALR_RING_ALIGN": 64,
      "ALR_RING_SIZE_MIN": 4096,
      "ALR_RING_SIZE_MAX": 'h8000_0000,
      "ALR_PIXEL_ALIGN": 16,
      "ALR_MAX_HEIGHT": 4320,
      "ALR_JOB_SLOTS": 4
  };

  function automatic int unsigned lowest_bit(longint unsigned mask);
    for (int unsigned bit_index = 0; bit_index < 64; bit_index++) begin
      if (mask[bit_index]) begin
        return bit_index;
      end
    end
    return 64;
  endfunction

  function automatic void add_field(ref value_table_t values, input string prefix,
                                    input longint unsigned mask);
    values[{prefix, "_SHIFT"}] = lowest_bit(mask);
    values[{prefix, "_MASK"}]  = mask;
  endfunction

  function automatic void fail(input string message);
    $display("%%Error: %s", message);
    errors++;
  endfunction

  // every line must read as NAME VALUE, each name once
  function automatic void load(input string path, ref value_table_t values);
    int              file;
    int              line_number;
    string           line;
    string           name;
    longint unsigned value;

    file = $fopen(path, "r");
    if (file == 0) begin
      $fatal(1, "cannot open %s, the prepare step did not run", path);
    end
    line_number = 0;
    while ($fgets(
        line, file
    ) != 0) begin
      line_number++;
      if ($sscanf(line, "%s %h", name, value) != 2 || name.substr(0, 3) != "ALR_") begin
        fail($sformatf("%s:%0d cannot be read: %s", path, line_number, line));
        continue;
      end
      if (values.exists(name)) begin
        fail($sformatf("%s:%0d defines %s twice", path, line_number, name));
      end
      values[name] = value;
    end
    $fclose(file);
    if (line_number == 0) begin
      fail($sformatf("%s is empty", path));
    end
  endfunction

  // values as the RTL packages define them
  function automatic void rtl_values(ref value_table_t values);
    status_reg_t  status;
    size_reg_t    size;
    qp_reg_t      qp;
    options_reg_t options;
    report_info_t report;

    values["ALR_REG_ID"]            = ADDR_ID;
    values["ALR_REG_CTRL"]          = ADDR_CTRL;
    values["ALR_REG_STATUS"]        = ADDR_STATUS;
    values["ALR_REG_CLK_FORCE"]     = ADDR_CLK_FORCE;
    values["ALR_REG_IRQ_STATUS"]    = ADDR_IRQ_STATUS;
    values["ALR_REG_IRQ_ENABLE"]    = ADDR_IRQ_ENABLE;
    values["ALR_REG_ERROR"]         = ADDR_ERROR;
    values["ALR_REG_LEVEL_IDC"]     = ADDR_LEVEL_IDC;
    values["ALR_REG_RING_BASE"]     = ADDR_RING_BASE;
    values["ALR_REG_RING_SIZE"]     = ADDR_RING_SIZE;
    values["ALR_REG_RING_RDPTR"]    = ADDR_RING_RDPTR;
    values["ALR_REG_RING_WRPTR"]    = ADDR_RING_WRPTR;
    values["ALR_REG_LUMA_ADDR"]     = ADDR_LUMA_ADDR;
    values["ALR_REG_CHROMA_ADDR"]   = ADDR_CHROMA_ADDR;
    values["ALR_REG_LUMA_STRIDE"]   = ADDR_LUMA_STRIDE;
    values["ALR_REG_CHROMA_STRIDE"] = ADDR_CHROMA_STRIDE;
    values["ALR_REG_SIZE"]          = ADDR_SIZE;
    values["ALR_REG_SLICE_MBS"]     = ADDR_SLICE_MBS;
    values["ALR_REG_QP"]            = ADDR_QP;
    values["ALR_REG_TARGET_BITS"]   = ADDR_TARGET_BITS;
    values["ALR_REG_BYTE_CAP"]      = ADDR_BYTE_CAP;
    values["ALR_REG_OPTIONS"]       = ADDR_OPTIONS;
    values["ALR_REG_JOB_PUSH"]      = ADDR_JOB_PUSH;
    values["ALR_REG_REPORT_INFO"]   = ADDR_REPORT_INFO;
    values["ALR_REG_REPORT_OFFSET"] = ADDR_REPORT_OFFSET;
    values["ALR_REG_REPORT_BYTES"]  = ADDR_REPORT_BYTES;
    values["ALR_REG_REPORT_POP"]    = ADDR_REPORT_POP;

    // reset values
    values["ALR_ID_RESET"]          = ID_VALUE;
    values["ALR_LEVEL_IDC_RESET"]   = LEVEL_IDC_RESET;
    values["ALR_RING_SIZE_RESET"]   = RING_SIZE_RESET;
    qp                              = '0;
    qp.qp                           = QP_RESET;
    qp.qp_max                       = QP_MAX_RESET;
    values["ALR_QP_RESET"]          = 32'(qp);

    // field layouts
    status                          = '0;
    status.allocated                = '1;
    add_field(values, "ALR_STATUS_ALLOCATED", 32'(status));
    status        = '0;
    status.active = '1;
    add_field(values, "ALR_STATUS_ACTIVE", 32'(status));
    status         = '0;
    status.reports = '1;
    add_field(values, "ALR_STATUS_REPORTS", 32'(status));
    status          = '0;
    status.aborting = 1'b1;
    add_field(values, "ALR_STATUS_ABORTING", 32'(status));
    status      = '0;
    status.busy = 1'b1;
    add_field(values, "ALR_STATUS_BUSY", 32'(status));

    size       = '0;
    size.width = '1;
    add_field(values, "ALR_SIZE_WIDTH", 32'(size));
    size        = '0;
    size.height = '1;
    add_field(values, "ALR_SIZE_HEIGHT", 32'(size));

    qp    = '0;
    qp.qp = '1;
    add_field(values, "ALR_QP_QP", 32'(qp));
    qp        = '0;
    qp.qp_min = '1;
    add_field(values, "ALR_QP_QP_MIN", 32'(qp));
    qp        = '0;
    qp.qp_max = '1;
    add_field(values, "ALR_QP_QP_MAX", 32'(qp));
    qp           = '0;
    qp.rc_enable = 1'b1;
    add_field(values, "ALR_QP_RC_ENABLE", 32'(qp));

    options                 = '0;
    options.deblock_disable = 1'b1;
    add_field(values, "ALR_OPTIONS_DEBLOCK_DISABLE", 32'(options));
    options                  = '0;
    options.chroma_qp_offset = '1;
    add_field(values, "ALR_OPTIONS_CHROMA_QP_OFFSET", 32'(options));
    options             = '0;
    options.aq_strength = '1;
    add_field(values, "ALR_OPTIONS_AQ_STRENGTH", 32'(options));

    report       = '0;
    report.valid = 1'b1;
    add_field(values, "ALR_REPORT_INFO_VALID", 32'(report));
    report     = '0;
    report.job = '1;
    add_field(values, "ALR_REPORT_INFO_JOB", 32'(report));
    report        = '0;
    report.status = frame_status_e'('1);
    add_field(values, "ALR_REPORT_INFO_STATUS", 32'(report));

    add_field(values, "ALR_SLICE_MBS", (64'(1) << SLICE_MBS_W) - 1);
    add_field(values, "ALR_LEVEL_IDC", (64'(1) << $bits(LEVEL_IDC_RESET)) - 1);
    add_field(values, "ALR_IRQ_FRAME_DONE", 64'(1) << IRQ_FRAME_DONE);
    add_field(values, "ALR_IRQ_ERROR", 64'(1) << IRQ_ERROR);
    add_field(values, "ALR_IRQ_ABORT_DONE", 64'(1) << IRQ_ABORT_DONE);
    add_field(values, "ALR_ERROR_PUSH_INVALID", 64'(1) << ERROR_PUSH_INVALID);
    add_field(values, "ALR_ERROR_PUSH_FULL", 64'(1) << ERROR_PUSH_FULL);
    add_field(values, "ALR_ERROR_READ_BUS_ERROR", 64'(1) << ERROR_READ_BUS);
    add_field(values, "ALR_ERROR_WRITE_BUS_ERROR", 64'(1) << ERROR_WRITE_BUS);
    add_field(values, "ALR_ERROR_POP_EMPTY", 64'(1) << ERROR_POP_EMPTY);

    // units and frame status codes
    for (unit_e unit = unit.first();; unit = unit.next()) begin
      values[{"ALR_", unit.name()}] = unit;
      if (unit == unit.last()) begin
        break;
      end
    end
    values["ALR_UNIT_COUNT"]     = UNIT_COUNT;
    values["ALR_CLK_FORCE_MASK"] = (64'(1) << UNIT_COUNT) - 1;
    for (frame_status_e code = code.first();; code = code.next()) begin
      values[{"ALR_", code.name()}] = code;
      if (code == code.last()) begin
        break;
      end
    end

    // limits
    values["ALR_RING_ALIGN"]    = 64'(1) << RING_ALIGN_W;
    values["ALR_RING_SIZE_MIN"] = RING_SIZE_MIN;
    values["ALR_RING_SIZE_MAX"] = RING_SIZE_MAX;
    values["ALR_PIXEL_ALIGN"]   = 64'(1) << PIXEL_ALIGN_W;
    values["ALR_MAX_HEIGHT"]    = MAX_HEIGHT;
    values["ALR_JOB_SLOTS"]     = JOB_SLOTS;
  endfunction

  initial begin
    string        build;
    value_table_t header;
    value_table_t map;
    value_table_t rtl;
    int unsigned  registers;
    int unsigned  decoded;

    if (!$value$plusargs("build=%s", build)) begin
      build = ".";
    end
    load({build, "/header_values.txt"}, header);
    load({build, "/map_values.txt"}, map);
    foreach (limits[name]) begin
      if (map.exists(name)) begin
        fail($sformatf("%s is both a limit and a register map entry", name));
      end
      map[name] = limits[name];
    end
    rtl_values(rtl);

    // header against the map, both ways
    foreach (header[name]) begin
      if (!map.exists(name)) begin
        fail($sformatf("header %s = 0x%0h is not in the register map", name, header[name]));
      end else if (header[name] != map[name]) begin
        fail($sformatf(
             "header %s = 0x%0h, the register map gives 0x%0h", name, header[name], map[name]));
      end
    end
    foreach (map[name]) begin
      if (!header.exists(name)) begin
        fail($sformatf("%s = 0x%0h of the register map is missing from the header", name, map[name]
             ));
      end
    end

    // RTL against the map
    foreach (rtl[name]) begin
      if (!map.exists(name)) begin
        fail($sformatf("RTL value %s = 0x%0h is not in the register map", name, rtl[name]));
      end else if (rtl[name] != map[name]) begin
        fail($sformatf(
             "RTL value %s = 0x%0h, the register map gives 0x%0h", name, rtl[name], map[name]));
      end
    end
    registers = 0;
    foreach (map[name]) begin
      if (name.len() > 8 && name.substr(0, 7) == "ALR_REG_") begin
        registers++;
        if (!rtl.exists(name)) begin
          fail($sformatf("register %s of the map has no address in the RTL", name));
        end
      end
    end

    // the address decoder selects exactly the registers of the map
    decoded = 0;
    for (reg_sel_e sel = sel.first();; sel = sel.next()) begin
      if (sel != SEL_NONE) begin
        decoded++;
        if (!map.exists({"ALR_REG_", sel.name().substr(4, sel.name().len() - 1)})) begin
          fail($sformatf("decoder entry %s is not a register of the map", sel.name()));
        end
      end
      if (sel == sel.last()) begin
        break;
      end
    end
    if (decoded != registers) begin
      fail($sformatf("the decoder selects %0d registers, the map lists %0d", decoded, registers));
    end

    $display("%0d header macros, %0d map entries (%0d registers), %0d RTL values compared",
             header.num(), map.num(), registers, rtl.num());
    if (errors != 0 || registers == 0) begin
      $fatal(1, "TEST FAILED: %0d differences", errors);
    end
    $display("TEST PASSED");
    $finish;
  end

endmodule
