// Escalation and fatal errors to the link manager
interface um_alarm_if;
  import um_pkg::*;

  logic         escalate;
  fatal_cause_t fatal;

  modport replay(output escalate);
  modport unpacker(output fatal);
  modport manager(input escalate, input fatal);
endinterface
