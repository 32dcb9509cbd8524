// Command window row and command tests of the retry engine
package ilo_retry_pkg;
  import ilo_pkg::*;

  // A part is flagged past its horizon (at most 33 cycles) one cycle after it
  // gets there, and its stamp is not looked at after that, so six bits do
  localparam int unsigned STAMP_W = 6;

  typedef logic [STAMP_W-1:0] stamp_t;

  // Commands as the window keeps them, without the fields that their slot
  // never uses. The issue stage sends those fields as zero.
  typedef struct packed {
    cmd_e       cmd;
    bank_addr_t bank;
    col_t       col;
    logic       par;
  } col_part_t;

  typedef struct packed {
    cmd_e       cmd;
    bank_addr_t bank;
    mr_addr_t   mr_addr;
    mr_data_t   mr_data;
    logic       par;
  } mnt_part_t;

  // Each row keeps its commands, with the open row of the column command,
  // so that dropped commands can be rebuilt from it
  typedef struct packed {
    stamp_t     col_stamp;
    col_part_t  col_cmd;
    row_t       col_row;
    col_issue_t col_tag;
    stamp_t     mnt_stamp;
    mnt_part_t  mnt_cmd;
  } win_row_t;

  // Slot fields to row parts and back
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic col_part_t col_part(phy_cmd_t cmd);
    col_part_t part;
    part.cmd  = cmd.cmd;
    part.bank = cmd.bank;
    part.col  = cmd.col;
    part.par  = cmd.par;
    return part;
  endfunction

  function automatic mnt_part_t mnt_part(phy_cmd_t cmd);
    mnt_part_t part;
    part.cmd     = cmd.cmd;
    part.bank    = cmd.bank;
    part.mr_addr = cmd.mr_addr;
    part.mr_data = cmd.mr_data;
    part.par     = cmd.par;
    return part;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic phy_cmd_t col_command(col_part_t part);
    phy_cmd_t cmd;
    cmd       = '0;
    cmd.valid = 1'b1;
    cmd.cmd   = part.cmd;
    cmd.bank  = part.bank;
    cmd.col   = part.col;
    cmd.par   = part.par;
    return cmd;
  endfunction

  function automatic phy_cmd_t mnt_command(mnt_part_t part);
    phy_cmd_t cmd;
    cmd         = '0;
    cmd.valid   = 1'b1;
    cmd.cmd     = part.cmd;
    cmd.bank    = part.bank;
    cmd.mr_addr = part.mr_addr;
    cmd.mr_data = part.mr_data;
    cmd.par     = part.par;
    return cmd;
  endfunction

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
