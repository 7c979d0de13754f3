// Drivers, monitors, firmware model and scoreboard of the dln_ top-level environment
package dln_tb_env_pkg;
  timeunit 1ns; timeprecision 1ps;
  import dln_tb_pkg::*;
`include "dln_tb_env.svh"
endpackage
