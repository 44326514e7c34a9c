// Wrong-acquisition rate run

#pragma once

// Trials through the RTL and the model; returns the exit status
int run_sync_rate(int argc, char** argv);
