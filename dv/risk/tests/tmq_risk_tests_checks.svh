// Risk gate checks tests
