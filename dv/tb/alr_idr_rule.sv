package alr_idr_rule_pkg;

  // idr_pic_id of every accepted job, decided in push order from the report statuses read at
  // the register port
  class alr_idr_rule;

    bit          first;
    bit          previous_whole;
    int unsigned previous_idr;
    bit          whole_seen;
    int unsigned whole_idr;

    function new();
      restart();
    endfunction

    function void restart();
      first          = 1'b1;
      previous_whole = 1'b0;
      previous_idr   = 0;
      whole_seen     = 1'b0;
      whole_idr      = 0;
    endfunction

    // A job whose predecessor was written whole alternates, and a job written whole after one
    // that an abort ended was pushed after that abort. Only when both jobs end in aborts can
    // the two pushes share one abort, and then after_abort, an abort cause seen on the bus
    // between the pushes, decides.
    function int unsigned next(bit whole, bit after_abort);
      int unsigned idr;
      if (first) begin
        idr = 0;
      end else if (previous_whole || !(whole || after_abort)) begin
        idr = 1 - previous_idr;
      end else begin
        idr = whole_seen ? 1 - whole_idr : 0;
      end
      first          = 1'b0;
      previous_whole = whole;
      previous_idr   = idr;
      if (whole) begin
        whole_seen = 1'b1;
        whole_idr  = idr;
      end
      return idr;
    endfunction

  endclass

endpackage
