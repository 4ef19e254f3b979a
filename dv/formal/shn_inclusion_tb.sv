// Random pipeline states into the decision, with the inclusion assertions live
module shn_inclusion_tb;

  import shn_pkg::*;

  logic                 clk;
  logic [          2:0] enables;
  logic                 slc_hit;
  logic                 slc_vic_found;
  logic                 slc_vic_shut;
  logic                 sf_hit;
  logic                 sf_vic_valid;
  logic                 sf_vic_none;
  logic [          1:0] vcam_hit;
  logic [          3:0] misc;
  logic                 all_used;
  logic                 demoted;
  logic [    WAY_W-1:0] ways              [4];
  shn_pass_req_t        pass;
  shn_trk_lock_t        own_lock;
  shn_tag_entry_t       slc_hit_entry;
  shn_tag_entry_t       slc_vic_entry;
  shn_sf_entry_t        sf_entry;
  int unsigned          granted;

  shn_inclusion_fv u_fv (
      .clk_i           (clk),
      .dmt_en_i        (enables[0]),
      .dct_en_i        (enables[1]),
      .instr_alloc_en_i(enables[2]),
      .slc_set_i       ('0),
      .sf_set_i        ('0),
      .slc_hit_i       (slc_hit),
      .slc_hit_way_i   (ways[0]),
      .slc_vic_found_i (slc_vic_found),
      .slc_vic_way_i   (ways[1]),
      .slc_vic_shut_i  (slc_vic_shut),
      .sf_hit_i        (sf_hit),
      .sf_way_i        (ways[2]),
      .pass_i          (pass),
      .own_lock_i      (own_lock),
      .slc_hit_entry_i (slc_hit_entry),
      .slc_vic_entry_i (slc_vic_entry),
      .sf_entry_i      (sf_entry),
      .sf_all_used_i   (all_used),
      .sf_vic_valid_i  (sf_vic_valid),
      .sf_vic_none_i   (sf_vic_none),
      .sf_vic_way_i    (ways[3]),
      .vcam_hit_i      (vcam_hit),
      .demoted_i       (demoted),
      .wbq_hit_i       (misc[0]),
      .wbq_full_i      (misc[1]),
      .wbq_idx_i       ('0),
      .bi_avail_i      (misc[2]),
      .excl_pass_i     (misc[3])
  );

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  // A random bit pattern for a packed struct
  function automatic logic [1023:0] random_bits();
    logic [1023:0] bits;
    for (int w = 0; w < 32; w++) begin
      bits[w*32+:32] = $urandom;
    end
    return bits;
  endfunction

  initial begin
    granted = 0;
    for (int cycle = 0; cycle < 50000; cycle++) begin
      @(negedge clk);
      enables = 3'($urandom);
      {slc_hit, slc_vic_found, sf_hit, sf_vic_valid, sf_vic_none} = 5'($urandom);
      vcam_hit = ($urandom_range(0, 3) == 0) ? 2'($urandom) : 2'b00;
      slc_vic_shut = ($urandom_range(0, 7) == 0);
      misc = 4'($urandom) | 4'b0100;
      all_used = 1'($urandom);
      demoted = ($urandom_range(0, 15) == 0);
      for (int w = 0; w < 4; w++) begin
        ways[w] = WAY_W'($urandom);
      end
      pass = shn_pass_req_t'(random_bits());
      pass.cls = shn_req_cls_e'($urandom_range(0, 11));
      pass.opcode = shn_req_op_e'($urandom_range(1, 27));
      pass.src_id = NID_W'($urandom_range(0, 40));
      own_lock = shn_trk_lock_t'(random_bits());
      slc_hit_entry = shn_tag_entry_t'(random_bits());
      slc_vic_entry = shn_tag_entry_t'(random_bits());
      sf_entry = shn_sf_entry_t'(random_bits());
      sf_entry.valid = 1'b1;
      @(posedge clk);
      granted += int'(u_fv.granted && u_fv.res.replay == RPL_NONE);
    end
    if (granted < 1000) begin
      $error("only %0d granting decisions were checked", granted);
    end
    $display("inclusion harness: %0d granting decisions checked", granted);
    $finish;
  end

endmodule
