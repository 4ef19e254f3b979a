// Random requests through one tracker and the decision, with the retirement bound live
module shn_retire_tb;

  import shn_pkg::*;

  localparam int unsigned LAT = 2;

  logic           clk;
  logic           rst_n;
  logic           alloc;
  shn_trk_alloc_t alloc_data;
  logic [8:0]     gnt;
  logic [LB_W-1:0] lb_idx;
  logic [LB_W-1:0] lb_pair_idx;
  logic [10:0]    done;
  shn_snp_done_t  snp_done;
  shn_resp_err_e  mem_err;
  logic           wdata_cancel;
  shn_resp_t      wdata_resp;
  logic           wdata_poison;
  logic           alu_illegal;
  logic [2:0]     enables;
  logic [9:0]     found;
  logic [WAY_W-1:0] ways[4];
  shn_tag_entry_t slc_hit_entry;
  shn_tag_entry_t slc_vic_entry;
  shn_sf_entry_t  sf_entry;
  logic [1:0]     vcam_hit;
  logic [WBQ_W-1:0] wbq_idx;
  int unsigned    retired[16];
  int unsigned    oldest;

  shn_retire_fv #(
      .LAT(LAT)
  ) u_fv (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .alloc_i         (alloc),
      .alloc_data_i    (alloc_data),
      .pass_gnt_i      (gnt[0]),
      .lb_gnt_i        (gnt[1]),
      .lb_idx_i        (lb_idx),
      .lb_pair_idx_i   (lb_pair_idx),
      .lb_free_gnt_i   (gnt[2]),
      .alt_free_gnt_i  (gnt[3]),
      .snp_gnt_i       (gnt[4]),
      .mem_gnt_i       (gnt[5]),
      .da_gnt_i        (gnt[6]),
      .rsp_gnt_i       (gnt[7]),
      .alu_gnt_i       (gnt[8]),
      .res_valid_i     (done[0]),
      .wbq_release_i   (done[1]),
      .snp_done_valid_i(done[2]),
      .snp_done_i      (snp_done),
      .mem_done_valid_i(done[3]),
      .mem_err_i       (mem_err),
      .da_done_valid_i (done[4]),
      .ack_valid_i     (done[5]),
      .wdata_valid_i   (done[6]),
      .wdata_cancel_i  (wdata_cancel),
      .wdata_resp_i    (wdata_resp),
      .wdata_poison_i  (wdata_poison),
      .rsp_sent_i      (done[7]),
      .alu_done_valid_i(done[8]),
      .alu_illegal_i   (alu_illegal),
      .enables_i       (enables),
      .slc_hit_i       (found[0]),
      .slc_hit_way_i   (ways[0]),
      .slc_vic_found_i (found[1]),
      .slc_vic_way_i   (ways[1]),
      .slc_vic_shut_i  (found[2]),
      .sf_hit_i        (found[3]),
      .sf_way_i        (ways[2]),
      .slc_hit_entry_i (slc_hit_entry),
      .slc_vic_entry_i (slc_vic_entry),
      .sf_entry_i      (sf_entry),
      .sf_vic_valid_i  (found[4]),
      .sf_vic_none_i   (found[5]),
      .sf_all_used_i   (found[9]),
      .sf_vic_way_i    (ways[3]),
      .vcam_hit_i      (vcam_hit),
      .wbq_hit_i       (found[6]),
      .wbq_full_i      (found[7]),
      .wbq_idx_i       (wbq_idx),
      .bi_avail_i      (found[8]),
      .excl_pass_i     (done[9])
  );

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  localparam shn_req_op_e OPS[25] = '{
      REQ_READ_SHARED, REQ_READ_CLEAN, REQ_READ_ONCE, REQ_READ_NO_SNP, REQ_READ_UNIQUE,
      REQ_CLEAN_SHARED, REQ_CLEAN_INVALID, REQ_MAKE_INVALID, REQ_CLEAN_UNIQUE, REQ_MAKE_UNIQUE,
      REQ_EVICT, REQ_WRITE_EVICT_FULL, REQ_WRITE_CLEAN_FULL, REQ_WRITE_BACK_FULL,
      REQ_WRITE_BACK_PTL, REQ_WRITE_UNIQUE_FULL, REQ_WRITE_UNIQUE_PTL,
      REQ_WRITE_UNIQUE_FULL_STASH, REQ_WRITE_UNIQUE_PTL_STASH, REQ_WRITE_NO_SNP_FULL,
      REQ_WRITE_NO_SNP_PTL, REQ_ATOMIC_STORE, REQ_ATOMIC_LOAD, REQ_ATOMIC_SWAP,
      REQ_ATOMIC_COMPARE
  };

  // A legal allocation: a request of any class, a back-invalidation or a flush
  function automatic shn_trk_alloc_t random_alloc();
    shn_trk_alloc_t a;
    int unsigned pick;
    a = '0;
    a.req = {$urandom, $urandom, $urandom, $urandom};
    a.bi_presence = $urandom;
    pick = $urandom_range(0, 30);
    if (pick < 25) begin
      a.kind = TRK_REQ;
      a.req.opcode = OPS[pick];
      a.cls = shn_classify(a.req.opcode);
      if ($urandom_range(0, 3) != 0) begin
        a.req.src_id = NID_W'($urandom_range(0, N_CLUSTER - 1));
      end
      if ((a.req.src_id >= NID_W'(N_CLUSTER))
          && (a.cls inside {CLS_DATALESS, CLS_EVICT, CLS_COPY_BACK})) begin
        a.req.src_id = '0;
      end
      if ($urandom_range(0, 1) == 0) begin
        a.req.stash_nid = NID_W'($urandom_range(0, N_CLUSTER - 1));
      end
    end else if (pick < 28) begin
      a.kind = TRK_BACK_INV;
      a.cls = CLS_BACK_INV;
      if (a.bi_presence == '0) begin
        a.bi_presence = 1;
      end
    end else begin
      a.kind = TRK_FLUSH;
      a.cls = CLS_FLUSH;
    end
    return a;
  endfunction

  // The first tracker past the bound, for the log
  bit reported = 1'b0;

  always @(posedge clk) begin
    if (rst_n && !u_fv.retires_in_time && !reported) begin
      reported = 1'b1;
      $display("retire harness: %s tracker, class %s, opcode %s, still busy after %0d cycles",
               u_fv.alloc_q.kind.name(), u_fv.alloc_q.cls.name(), u_fv.alloc_q.req.opcode.name(),
               u_fv.live_q);
    end
  end

  // Retirements by class, stashing writes counted apart
  always @(posedge clk) begin
    if (rst_n && u_fv.retire) begin
      retired[u_fv.is_stash ? 11 : (u_fv.alloc_q.kind == TRK_REQ) ? int'(u_fv.alloc_q.cls) :
              12 + int'(u_fv.alloc_q.kind)]++;
      if (u_fv.live_q > oldest) begin
        oldest = u_fv.live_q;
      end
    end
  end

  initial begin
    int unsigned total;
    int unsigned classes;
    for (int c = 0; c < 16; c++) begin
      retired[c] = 0;
    end
    oldest = 0;
    rst_n = 1'b0;
    alloc = 1'b0;
    alloc_data = '0;
    gnt = '0;
    done = '0;
    enables = 3'($urandom);
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    for (int cycle = 0; cycle < 1000000; cycle++) begin
      @(negedge clk);
      // A tracker past the bound stays stuck, so the run ends at its first failure
      if (reported) begin
        break;
      end
      if ((cycle % 100000) == 0) begin
        enables = 3'($urandom);
      end
      alloc = !u_fv.busy && !u_fv.retire && ($urandom_range(0, 3) == 0);
      alloc_data = random_alloc();
      // Grants and answers come at random, and always in the last cycle the bound allows
      for (int w = 0; w < 9; w++) begin
        gnt[w] = ($urandom_range(0, 2) == 0) || (u_fv.wait_q[14-w] >= 3'(LAT - 1));
      end
      done[0] = ($urandom_range(0, 2) == 0) || (u_fv.wait_q[5] >= 3'(LAT - 1));
      done[1] = ($urandom_range(0, 2) == 0) || (u_fv.wait_q[4] >= 3'(LAT - 1));
      done[2] = ($urandom_range(0, 2) == 0) || (u_fv.wait_q[3] >= 3'(LAT - 1));
      done[3] = ($urandom_range(0, 2) == 0) || (u_fv.wait_q[2] >= 3'(LAT - 1));
      done[4] = ($urandom_range(0, 2) == 0) || (u_fv.wait_q[1] >= 3'(LAT - 1));
      done[8] = ($urandom_range(0, 2) == 0) || (u_fv.wait_q[0] >= 3'(LAT - 1));
      done[5] = ($urandom_range(0, 2) == 0) || (u_fv.ev_wait_q[0] >= 3'(LAT - 1));
      done[6] = ($urandom_range(0, 2) == 0) || (u_fv.ev_wait_q[1] >= 3'(LAT - 1));
      done[7] = ($urandom_range(0, 2) == 0) || (u_fv.ev_wait_q[2] >= 3'(LAT - 1));
      done[9] = 1'($urandom);
      done[10] = 1'b0;
      lb_idx = LB_W'($urandom);
      lb_pair_idx = lb_idx + LB_W'($urandom_range(1, N_LB - 1));
      snp_done = shn_snp_done_t'({$urandom, $urandom});
      if (snp_done.data_dirty) begin
        snp_done.data_rcvd = 1'b1;
      end
      if (!u_fv.snp_fwd_q || (u_fv.snp_op_q == SNP_STASH)) begin
        snp_done.fwded = 1'b0;
      end
      if (u_fv.snp_op_q != SNP_STASH) begin
        snp_done.stash_accepted = 1'b0;
      end
      mem_err = ($urandom_range(0, 1) == 0) ? shn_resp_err_e'($urandom) : ERR_OK;
      wdata_cancel = (u_fv.cls_q inside {CLS_WRITE_UNIQUE, CLS_WRITE_NOSNP})
          && ($urandom_range(0, 3) == 0);
      wdata_resp = shn_resp_t'($urandom);
      wdata_poison = ($urandom_range(0, 7) == 0);
      alu_illegal = ($urandom_range(0, 7) == 0);
      found = 10'($urandom);
      found[2] = ($urandom_range(0, 3) == 0);
      found[5] = ($urandom_range(0, 3) == 0);
      found[8] = ($urandom_range(0, 3) != 0);
      for (int w = 0; w < 4; w++) begin
        ways[w] = WAY_W'($urandom);
      end
      slc_hit_entry = shn_tag_entry_t'($urandom);
      slc_vic_entry = shn_tag_entry_t'($urandom);
      sf_entry = shn_sf_entry_t'({$urandom, $urandom});
      vcam_hit = ($urandom_range(0, 3) == 0) ? 2'($urandom) : 2'b00;
      // The tracker's own line as the last decided pass left it
      if (u_fv.line_known_q) begin
        found[0] = u_fv.slc_hit_q;
        ways[0] = u_fv.slc_way_q;
        slc_hit_entry.dirty = u_fv.slc_dirty_q;
        found[3] = u_fv.sf_hit_q;
        ways[2] = u_fv.sf_way_q;
        sf_entry.presence = u_fv.sf_entry_q.presence;
        sf_entry.unique_flag = u_fv.sf_entry_q.unique_flag;
      end
      slc_hit_entry.valid = 1'b1;
      slc_hit_entry.tag = shn_slc_tag(u_fv.pass_q.line);
      sf_entry.valid = 1'b1;
      sf_entry.tag = shn_sf_tag(u_fv.pass_q.line);
      wbq_idx = WBQ_W'($urandom);
    end
    total = 0;
    classes = 0;
    for (int c = 0; c < 16; c++) begin
      total += retired[c];
      classes += int'(retired[c] != 0);
      $display("retire harness: class %0d retired %0d times", c, retired[c]);
    end
    if (classes < 14) begin
      $error("only %0d of 14 classes retired", classes);
    end
    $display("retire harness: %0d trackers retired, oldest at %0d cycles", total, oldest);
    $finish;
  end

endmodule
