// MSI-X function proof: nd_irq with two vectors whose owners move between
// the PF and VF 1 at any time, between free models of nd_cq, nd_regs and the
// host

module nd_irq_fv (
    input logic clk,
    input logic any_clear,
    input logic any_ev_valid,
    input logic [7:0] any_ev_vec,
    input logic [1:0] any_move,
    input logic [1:0] any_mask_write,
    input logic [1:0] any_mask_value,
    input logic [1:0] any_off,
    input logic any_coal_valid,
    input logic [7:0] any_coal_vec,
    input logic [7:0] any_coal_thr,
    input logic [7:0] any_coal_time,
    input logic any_coal_cd,
    input logic [31:0] any_data,
    input logic any_awready,
    input logic any_wready,
    input logic any_bvalid,
    input logic [1:0] any_bresp
);

  localparam int NUM_IOQ = 1;
  localparam int NUM_VF = 1;
  localparam int NUM_Q = NUM_IOQ + 1;
  localparam int REF_DEPTH = 8;

  logic booted = 1'b0;
  always_ff @(posedge clk) booted <= 1'b1;
  wire rst_n = booted;

  // DUT wiring
  logic irq_tbl_rd_valid;
  logic [7:0] irq_tbl_rd_vec;
  logic [63:0] regs_tbl_rd_addr;
  logic [5:0] regs_tbl_rd_func;
  logic [NUM_Q-1:0] regs_msix_mask;
  logic [NUM_Q-1:0] regs_vec_clear;
  logic irq_awvalid;
  logic irq_awready;
  logic [63:0] irq_awaddr;
  logic [5:0] irq_awuser;
  logic irq_wvalid;
  logic irq_wready;
  logic irq_bvalid;

  nd_irq #(
      .NUM_IOQ (NUM_IOQ),
      .NUM_TAGS(8),
      .NUM_RD  (4),
      .NUM_VF  (NUM_VF),
      .PRESCALE(4)
  ) u_irq (
      .clk               (clk),
      .rst_n             (rst_n),
      .ctl_clear         (any_clear),
      .cq_irq_valid      (any_ev_valid),
      .cq_irq_vec        (any_ev_vec),
      .irq_tbl_rd_valid  (irq_tbl_rd_valid),
      .irq_tbl_rd_vec    (irq_tbl_rd_vec),
      .regs_tbl_rd_addr  (regs_tbl_rd_addr),
      .regs_tbl_rd_data  (any_data),
      .regs_tbl_rd_func  (regs_tbl_rd_func),
      .regs_msix_mask    (regs_msix_mask),
      .regs_vec_clear    (regs_vec_clear),
      .irq_pba           (),
      .regs_coal_wr_valid(any_coal_valid),
      .regs_coal_vec     (any_coal_vec),
      .regs_coal_thr     (any_coal_thr),
      .regs_coal_time    (any_coal_time),
      .regs_coal_cd      (any_coal_cd),
      .irq_awvalid       (irq_awvalid),
      .irq_awready       (irq_awready),
      .irq_awaddr        (irq_awaddr),
      .irq_awlen         (),
      .irq_awuser        (irq_awuser),
      .irq_wvalid        (irq_wvalid),
      .irq_wready        (irq_wready),
      .irq_wdata         (),
      .irq_wstrb         (),
      .irq_wlast         (),
      .irq_bvalid        (irq_bvalid),
      .irq_bresp         (any_bresp),
      .irq_cfs_set       (),
      .irq_cfs_func      (),
      .irq_ev_valid      (),
      .irq_ev_data       (),
      .irq_idle          ()
  );

  // nd_regs model: a vector may change owner in any cycle. The move masks it
  // from the next cycle and clears it in the two cycles after the move, as
  // the function table does. Firmware may mask or unmask at any other time,
  // and a function whose MSI-X is off masks all its vectors.
  logic [NUM_Q-1:0] owner;
  logic [NUM_Q-1:0] mask_q;
  logic [NUM_Q-1:0] move_q1;
  logic [NUM_Q-1:0] move_q2;
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      owner   <= '0;
      mask_q  <= '1;
      move_q1 <= '0;
      move_q2 <= '0;
    end else begin
      owner   <= owner ^ any_move;
      mask_q  <= any_move | (any_mask_write & any_mask_value) | (~any_mask_write & mask_q);
      move_q1 <= any_move;
      move_q2 <= move_q1;
    end
  end
  assign regs_msix_mask = mask_q | any_off;
  assign regs_vec_clear = move_q1 | move_q2;

  // The table answers in the next cycle with the owner of the vector read.
  // Its address names the vector, so a message shows which answer it took.
  logic answer_q;
  logic answer_vec_q;
  logic [5:0] answer_func_q;
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      answer_q <= 1'b0;
    end else begin
      answer_q <= irq_tbl_rd_valid;
    end
    if (irq_tbl_rd_valid) begin
      answer_vec_q  <= irq_tbl_rd_vec[0];
      answer_func_q <= {5'd0, owner[irq_tbl_rd_vec[0]]};
    end
  end
  assign regs_tbl_rd_func = answer_func_q;
  assign regs_tbl_rd_addr = {59'd0, answer_vec_q, 4'h0};

  // host: AW and W with any back-pressure, one B per W beat taken
  logic [6:0] b_owed;
  assign irq_awready = any_awready;
  assign irq_wready  = any_wready;
  assign irq_bvalid  = any_bvalid && b_owed != '0;
  always_ff @(posedge clk) begin
    if (!rst_n) b_owed <= '0;
    else b_owed <= b_owed + 7'(irq_wvalid && irq_wready) - 7'(irq_bvalid);
  end

  // reference: the table answers in read order, each leaving when its
  // address is taken or when its vector is masked at the head
  logic [3:0] ref_count;
  logic [5:0] ref_func[REF_DEPTH];
  logic ref_vec[REF_DEPTH];
  wire ref_head_valid = ref_count != '0 || answer_q;
  wire [5:0] ref_head_func = ref_count != '0 ? ref_func[0] : answer_func_q;
  wire ref_head_vec = ref_count != '0 ? ref_vec[0] : answer_vec_q;
  wire aw_take = irq_awvalid && irq_awready;
  wire ref_pop = ref_head_valid && (aw_take || regs_msix_mask[ref_head_vec]);
  wire ref_push = answer_q && !(ref_count == '0 && ref_pop);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ref_count <= '0;
    end else begin
      ref_count <= ref_count + 4'(ref_push) - 4'(ref_pop && ref_count != '0);
      for (int i = 0; i < REF_DEPTH; i++) begin
        if (ref_pop && ref_count != '0) begin
          if (i + 1 < REF_DEPTH) begin
            ref_func[i] <= ref_func[i+1];
            ref_vec[i]  <= ref_vec[i+1];
          end
          if (ref_push && 4'(i + 1) == ref_count) begin
            ref_func[i] <= answer_func_q;
            ref_vec[i]  <= answer_vec_q;
          end
        end else if (ref_push && 4'(i) == ref_count) begin
          ref_func[i] <= answer_func_q;
          ref_vec[i]  <= answer_vec_q;
        end
      end
    end
  end

  // properties
  always_comb begin
    if (rst_n) begin
      message_func : assert (!aw_take || irq_awuser == ref_head_func);
      message_of_answer :
      assert (!irq_awvalid || (ref_head_valid && !regs_msix_mask[ref_head_vec] &&
                               irq_awaddr == {59'd0, ref_head_vec, 4'h0}));
      inv_ref_room : assert (ref_count <= 4'd5);
    end
  end

  // a message of VF 1 behind another message
  vf_message_queued :
  cover property (@(posedge clk) rst_n && aw_take && irq_awuser == 6'd1 && ref_count != '0);

endmodule
