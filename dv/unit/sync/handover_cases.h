// Acquisition handover cases for the ingress and synchronizer

#pragma once

// Runs every case, or the one named after --only; returns the exit status
int run_handover_cases(int argc, char** argv);
