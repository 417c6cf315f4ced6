package abj_tb_pkg;

  // REGISTER MAP
  localparam int RegId = 'h000, RegCaps = 'h004, RegCtrl = 'h008, RegStatus = 'h00C;
  localparam int RegErrStatus = 'h010, RegIrqStatus = 'h014, RegIrqEnable = 'h018;
  localparam int RegJobTimeout = 'h01C, RegDrainTimeout = 'h020, RegIrqThreshold = 'h024;
  localparam int RegIrqTimer = 'h028, RegCplBaseLo = 'h040, RegCplBaseHi = 'h044;
  localparam int RegCplSize = 'h048, RegCplProd = 'h04C, RegCplCons = 'h050, RegCplCtrl = 'h054;
  localparam int RegLoaderWait = 'h060, RegLoaderWaitClr = 'h064;
  localparam int QBaseLo = 'h00, QBaseHi = 'h04, QSize = 'h08, QHead = 'h0C, QTail = 'h10;
  localparam int QCtrl = 'h14, QStatus = 'h18;

  function automatic int qreg(int q, int offset);
    return 'h100 + 'h20 * q + offset;
  endfunction

  // AXI IDS OF THE MANAGER PORT
  localparam int IdDesc = 0, IdTable = 1, IdLlr = 2, IdHarqRd = 3, IdHarqWr = 4, IdLdpcOut = 5;
  localparam int IdResult = 6, IdCpl = 7, IdTurboIn = 8, IdTurboOut = 9, IdEncIn = 10, IdEncOut = 11;

  localparam int RespSlvErr = 2, RespDecErr = 3;

  function automatic string status_name(int status);
    string names[9] = '{"OK", "DESC_ERROR", "UNSUPPORTED", "ABORTED", "TIMEOUT", "SLVERR", "DECERR",
                        "NO_CODE_TABLE", "TABLE_ERROR"};
    if (status >= 0 && status < 9) return names[status];
    return $sformatf("status %0d", status);
  endfunction

  // BUS RECORDS
  typedef struct {
    int     id;
    longint addr;
    byte    data;
  } data_write_t;

  typedef struct {
    longint addr;
    int     resp;
  } cpl_write_t;

  typedef struct {
    int     id;
    longint addr;
    int     beats;
  } read_t;

endpackage
