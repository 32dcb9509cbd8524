// Command window row and command tests of the retry engine
package ilo_retry_pkg;
  import ilo_pkg::*;

  localparam int unsigned STAMP_W = 8;

  typedef logic [STAMP_W-1:0] stamp_t;

  // Each row keeps its commands whole, with the open row of the column
  // command, so that dropped commands can be rebuilt from it
  typedef struct packed {
    stamp_t     col_stamp;
    phy_cmd_t   col_cmd;
    row_t       col_row;
    col_issue_t col_tag;
    stamp_t     mnt_stamp;
    phy_cmd_t   mnt_cmd;
  } win_row_t;

  // Command tests look at a few fields only
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic is_clear(phy_cmd_t cmd);
    return (cmd.cmd == CMD_MRW) && (cmd.mr_addr == MR_CLEAR_ADDR) && (cmd.mr_data == MR_CLEAR_DATA);
  endfunction

  function automatic logic is_refresh(phy_cmd_t cmd);
    return (cmd.cmd == CMD_REFPB) || (cmd.cmd == CMD_REFAB);
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

endpackage
