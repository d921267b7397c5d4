// A fetched job, accepted or rejected
interface ly_job_if;
  import ly_pkg::*;

  logic valid;
  logic ready;
  job_t job;
  err_e err;

  modport src(output valid, output job, output err, input ready);
  modport dst(input valid, input job, input err, output ready);
endinterface
