package abj_turbo_tb_pkg;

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
