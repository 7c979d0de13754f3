// Reference model of the dln_ top-level environment
package dln_tb_pkg;
  timeunit 1ns; timeprecision 1ps;
`include "dln_tb_model.svh"
endpackage
