// FORMAT and FLUSH sequencing between the registers and the units.
interface coo_mcc_ctl_if;
  logic hold;      // front end accepts no new request
  logic fe_idle;   // front end holds no request
  logic pool_waiting;  // a request waits for a free-list refill
  logic rp_idle;   // repack engine holds no page
  logic md_format; // one-cycle start
  logic md_flush;  // one-cycle start
  logic md_busy;
  logic fl_flush;  // one-cycle start
  logic fl_busy;

  modport regs(
      output hold,
      input fe_idle,
      input rp_idle,
      output md_format,
      output md_flush,
      input md_busy,
      output fl_flush,
      input fl_busy
  );
  modport frontend(input hold, output fe_idle, output pool_waiting);
  modport repack(output rp_idle);
  modport meta(input md_format, input md_flush, output md_busy);
  modport alloc(input fl_flush, output fl_busy, input pool_waiting);
endinterface
