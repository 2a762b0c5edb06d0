// decimator model and control-path helpers over DPI
#include "rdm_model.h"
