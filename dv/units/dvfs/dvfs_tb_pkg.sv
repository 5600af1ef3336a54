package dvfs_tb_pkg;

  // REGULATOR MODES
  localparam int REG_NORMAL = 0;
  localparam int REG_NOACK = 1;  // never acknowledges, the timeout ends every wait
  localparam int REG_OLDTAG = 2;  // acknowledges with the tag before the current one
  localparam int REG_STALE = 3;  // a superseded request is still acknowledged later

  // FLL MODES
  localparam int FLL_NORMAL = 0;
  localparam int FLL_NOLOCK = 1;
  localparam int FLL_STALE = 2;  // a lock for the previous tag precedes each real lock

endpackage
