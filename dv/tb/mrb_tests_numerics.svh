    // element columns of the special rows
    localparam int ColMixed = 0;
    localparam int ColPairs = 1;
    localparam int ColNegNan = 2;
    localparam int ColPayloadNan = 3;
    localparam int ColSignalNan = 4;
    localparam int ColInfinities = 5;
    localparam int ColNegZero = 6;
    localparam int ColSubnormal = 7;

    // rows 0 to 3 hold overflowing sums, NaNs that are not canonical, infinities, -0.0 and a subnormal
    function bit [31:0] special_element(int row, int col, bit [31:0] ordinary);
      case (col)
        ColMixed: return row == 1 ? 32'hff00_0000 : row < 3 ? 32'h7f00_0000 : ordinary;
        ColPairs: return row < 2 ? 32'h7f00_0000 : 32'hff00_0000;
        ColNegNan: return row == 0 ? 32'hffc0_0000 : ordinary;
        ColPayloadNan: return row == 0 ? 32'h7fc0_0001 : ordinary;
        ColSignalNan: return row == 0 ? 32'h7f80_0001 : ordinary;
        ColInfinities: return row == 0 ? 32'h7f80_0000 : row == 1 ? 32'hff80_0000 : ordinary;
        ColNegZero: return row == 0 ? 32'h8000_0000 : ordinary;
        ColSubnormal: return row == 0 ? 32'h0000_0001 : ordinary;
        default: return ordinary;
      endcase
    endfunction

    // lone rows and short bags of special values under every mode and order
    task test_special_values();
      mrb_tbl_desc d;
      int queue = 0;
      longint bags[$][$];
      bags.push_back({0});
      bags.push_back({1});
      bags.push_back({0, 1, 2});
      bags.push_back({2, 0, 1});
      bags.push_back({0, 1, 2, 3});
      bags.push_back({2, 3, 0, 1});
      bags.push_back({3, 5});
      start_block();
      make_table(4, TbFmtFp32, 16, 64, 0, d);
      for (int row = 0; row < 4; row++) begin
        for (int col = 0; col < d.dim; col++) begin
          longint unsigned addr = d.row_addr(row) + 4 * col;
          store.write32(addr, special_element(row, col, store.read32(addr)));
        end
      end
      setup_queues(10);
      for (int pool = TbPoolSum; pool <= TbPoolWsum; pool++) begin
        for (int order = TbOrderArrival; order <= TbOrderDeterministic; order++) begin
          mrb_job j = new();
          j.queue = queue++;
          j.table_id = 4;
          j.pool = pool;
          j.order = order;
          j.out_fmt = TbOutFp32;
          j.tag = $urandom;
          foreach (bags[b]) j.add_bag(bags[b], {32'h3fc0_0000, 32'hbf00_0000, 32'h4000_0000, 32'h3f80_0000});
          u_host.job(j);
        end
      end

      // the narrow formats turn every NaN into their own quiet NaN
      for (int fmt = TbOutBf16; fmt <= TbOutFp16; fmt++) begin
        mrb_job j = new();
        j.queue = queue++;
        j.table_id = 4;
        j.pool = TbPoolSum;
        j.order = TbOrderDeterministic;
        j.out_fmt = fmt;
        j.tag = $urandom;
        foreach (bags[b]) j.add_bag(bags[b]);
        u_host.job(j);
      end
      drain();
      check_completion_counts();
      if (sb.vectors_checked != 10 * bags.size())
        tb_error($sformatf("%0d vectors checked, %0d expected", sb.vectors_checked, 10 * bags.size()));
    endtask
