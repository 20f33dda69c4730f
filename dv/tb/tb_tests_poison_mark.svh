// ============================================================================
// tb_tests_poison_mark.svh : read-modify-writes on poisoned lines under a mark
// ============================================================================

typedef enum int {
  PM_ADD,
  PM_CAS,
  PM_FADD,
  PM_PWRITE,
  PM_PWRITE_WIDE,
  PM_FWRITE,
  PM_KINDS
} poison_mark_kind_t;

// One request that needs the line's fill in a context
function automatic void poison_mark_request(poison_mark_kind_t kind, bit [39:0] line_addr);
  case (kind)
    PM_ADD:   amo_send(amo_op(OP_ADD, 3, line_addr + 40'd8, 128'd5));
    PM_CAS:   amo_send(amo_op(OP_CAS, 3, line_addr + 40'd16, 128'd0, 128'h1234));
    PM_FADD:  amo_send(amo_op(OP_FADD, 2, line_addr + 40'd36, {96'd0, 32'h3f80_0000}));
    PM_PWRITE: axi_write(wr_bytes(line_addr + 40'd4, 2, gen.rand_line()));
    PM_PWRITE_WIDE: axi_write(wr_bytes(line_addr + 40'd32, 5, gen.rand_line()));
    PM_FWRITE: axi_write(wr_full(line_addr, gen.rand_line()));
    default:  ;
  endcase
endfunction

// ============================================================================
// DR-13: poisoned fills through a context while a device is marked
// ============================================================================

task automatic t_fill_poison_marked();
  int        marks[4] = '{0, 3, 8, 9};
  int        n = 0;
  int        n_read_poisoned = 0;
  bit [33:0] merged[$];
  bit [33:0] replaced[$];
  bit [33:0] untouched[$];

  for (int ue_mode = 0; ue_mode < 2; ue_mode++) begin
    wait_idle();
    set_mode(0, ue_mode);

    foreach (marks[k]) begin
      forget_corrupt();
      merged.delete();
      replaced.delete();
      untouched.delete();
      set_marks(1, marks[k], 1, 9 - marks[k]);

      for (int sub = 0; sub < 2; sub++) begin
        int md = sub ? 9 - marks[k] : marks[k];
        for (int kind = 0; kind < PM_KINDS; kind++) begin
          for (int err = 0; err < 3; err++) begin
            bit [39:0] l = fresh_line(sub);
            axi_burst  r;
            seed_poisoned(l, data_pattern(n % 6));

            // Poison alone, then an error of the marked device on top
            if (err != 0) begin
              cw_t pattern = (err == 1) ? uniform_pattern(md, nonzero_sym()) :
                  stuck_pattern(model.dram.read(l[39:6]), md, 4'hf, n % 2);
              expect_poisoned(l, pattern, $sformatf("error on marked device %0d", md));
              if (decode_status(l, model.dram.read(l[39:6]) ^ pattern) != DEC_POISON)
                fail($sformatf("line %h: error on marked device %0d does not decode as POISON", l, md));
              inject(l, pattern);
            end else if (decode_status(l, model.dram.read(l[39:6])) != DEC_POISON) begin
              fail($sformatf("seeded line %h does not decode as POISON under mark %0d", l, md));
            end

            poison_mark_request(poison_mark_kind_t'(kind), l);
            r = rd_line(l);
            axi_read(r);
            wait_burst(r);

            // Only a full write clears the poison of the fill
            if (ue_mode == 0 && r.exp_poison[0] != (kind != PM_FWRITE))
              fail($sformatf("line %h after request kind %0d: expected poisoned %0d, model has %0d", l,
                             kind, kind != PM_FWRITE, r.exp_poison[0]));
            if (r.exp_poison[0]) n_read_poisoned++;
            if (kind == PM_PWRITE || kind == PM_PWRITE_WIDE) merged.push_back(l[39:6]);
            if (kind == PM_FWRITE) replaced.push_back(l[39:6]);
            if (kind <= PM_FADD) untouched.push_back(l[39:6]);
            n++;
          end
        end
      end

      // Written codewords, decoded under the same mark
      wait_idle();
      drain(wb_delay_now);
      foreach (merged[i]) begin
        bit [39:0] a = {merged[i], 6'd0};
        if (!wr_cmd_count.exists(merged[i])) fail($sformatf("merged poisoned line %h never written back", a));
        else if (!model.dram.value(merged[i]).poison) fail($sformatf("line %h lost its poison", a));
        else if (decode_status(a, model.dram.read(merged[i])) != DEC_POISON)
          fail($sformatf("line %h written back without the poison pattern", a));
      end
      foreach (untouched[i]) begin
        if (wr_cmd_count.exists(untouched[i]))
          fail($sformatf("line %h written back after an atomic that was not performed", {untouched[i], 6'd0}));
      end
      foreach (replaced[i]) begin
        bit [39:0] a = {replaced[i], 6'd0};
        if (model.dram.value(replaced[i]).poison) fail($sformatf("line %h kept its poison after a full write", a));
        else if (decode_status(a, model.dram.read(replaced[i])) != DEC_CLEAN)
          fail($sformatf("line %h after a full write does not decode as CLEAN", a));
      end
    end
    forget_corrupt();
    set_marks(0, 0, 0, 0);
  end
  set_mode(0, 0);
  $display("poisoned lines under a mark: %0d, read back poisoned %0d, decoded UE %0d, POISON %0d", n,
           n_read_poisoned, n_dec_seen[DEC_UE], n_dec_seen[DEC_POISON]);
  finish_test();
endtask
