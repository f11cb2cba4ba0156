/* ============================================================================
 * cordic_model.c : double-precision vectoring and rotation reference
 * ============================================================================ */

#include <math.h>

/* Verilator builds C sources with the C++ compiler */
#ifdef __cplusplus
extern "C" {
#endif

static const double TWO_PI = 6.283185307179586476925286766559;

/* Gain of the given number of CORDIC micro-rotations */
double cordic_gain(int iterations)
{
    double gain = 1.0;
    for (int i = 0; i < iterations; i++)
        gain *= sqrt(1.0 + ldexp(1.0, -2 * i));
    return gain;
}

double model_magnitude(int x, int y, int iterations)
{
    return cordic_gain(iterations) * hypot((double)x, (double)y);
}

/* Angle in LSB of a turn of 2^angle_bits, in [0, 2^angle_bits) */
double model_angle(int x, int y, int angle_bits)
{
    double turns = atan2((double)y, (double)x) / TWO_PI;
    if (turns < 0.0)
        turns += 1.0;
    return turns * ldexp(1.0, angle_bits);
}

void model_rotate(int x, int y, int angle, int angle_bits, double *out_x, double *out_y)
{
    double theta = (double)angle * TWO_PI / ldexp(1.0, angle_bits);
    *out_x = (double)x * cos(theta) - (double)y * sin(theta);
    *out_y = (double)x * sin(theta) + (double)y * cos(theta);
}

#ifdef __cplusplus
}
#endif
