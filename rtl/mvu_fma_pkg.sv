// FMA unit types
package mvu_fma_pkg;
  import mvu_pkg::*;

  // Core operand source. A is vs1 or the scalar, and FSRC_CONST is 1.0 as a
  // multiplier or a zero of the product's sign as the addend.
  typedef enum logic [1:0] {
    FSRC_A     = 2'd0,
    FSRC_B     = 2'd1,
    FSRC_C     = 2'd2,
    FSRC_CONST = 2'd3
  } fma_src_e;

  typedef struct packed {
    fma_src_e sel_m1;
    fma_src_e sel_m2;
    fma_src_e sel_add;
    vsew_e    fmt_m1;
    vsew_e    fmt_m2;
    vsew_e    fmt_add;
    vsew_e    fmt_dst;
    logic     neg_prod;
    logic     neg_add;
    frm_e     rm;
  } fma_ctl_t;

  // Unbiased datapath exponent
  typedef logic signed [13:0] fma_exp_t;

  // Element state after stage 1
  typedef struct packed {
    logic           addend_off;
    logic           sign_prod;
    logic           eff_sub;
    logic           nan;
    logic infinite;
    logic           inf_sign;
    logic           invalid;
    logic           both_zero;
    fma_exp_t       exp;
  } fma_elem_t;

  // Write-back entry control
  typedef struct packed {
    logic                   final_step;
    logic [SLOT_W-1:0]      slot;
    logic [GROUP_IDX_W-1:0] group;
    logic [4:0]             fflags;
    logic [GROUP_BYTES-1:0] be;
  } wb_ctl_t;

endpackage
